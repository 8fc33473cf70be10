#include "tb_env.h"

#include <algorithm>
#include <cstdio>
#include <cstdlib>
#include <cstring>

namespace tb {

void set_wide(VlWide<16>& wide, const uint8_t* bytes) {
  for (int w = 0; w < 16; ++w) {
    uint32_t value;
    std::memcpy(&value, bytes + 4 * w, 4);
    wide[w] = value;
  }
}

void get_wide(const VlWide<16>& wide, uint8_t* bytes) {
  for (int w = 0; w < 16; ++w) {
    const uint32_t value = wide[w];
    std::memcpy(bytes + 4 * w, &value, 4);
  }
}

static std::vector<uint64_t> wide_payload(const VlWide<16>& wide) {
  std::vector<uint64_t> words;
  for (int w = 0; w < 16; ++w) words.push_back(wide[w]);
  return words;
}

void Reporter::error(uint64_t cycle, const std::string& message) {
  if (errors_ < shown) std::printf("  ERROR @%llu: %s\n", static_cast<unsigned long long>(cycle), message.c_str());
  if (errors_ == shown) std::printf("  (further errors not shown)\n");
  ++errors_;
}

void Reporter::note(const std::string& message) { std::printf("  %s\n", message.c_str()); }

void StabilityCheck::sample(Env& env, bool valid, bool ready, const std::vector<uint64_t>& payload) {
  if (held_) {
    if (!valid) {
      env.error(name_ + ": valid dropped before ready");
    } else if (payload != payload_) {
      env.error(name_ + ": payload changed while valid and not ready");
    }
  }
  held_ = valid && !ready;
  if (held_) payload_ = payload;
}

// host memory

void HostMemory::reset() {
  reads_.clear();
  writes_.clear();
  responses_.clear();
  presenting_.reset();
  ar_check_.reset();
  aw_check_.reset();
  w_check_.reset();
}

void HostMemory::drive(Vmsm_top& top) {
  Traffic& traffic = env_.traffic;
  Random& random = env_.random();
  const bool active = !env_.in_reset;
  const bool fixed = traffic.host_fixed_latency;
  arready_ = active && (fixed || random.chance(traffic.host_arready));
  top.m_axi_host_arready = arready_;

  const bool gap = !fixed && random.chance(traffic.host_rgap);
  if (!presenting_ && active && !gap) {
    std::vector<size_t> candidates;
    std::set<uint32_t> seen;
    size_t oldest = reads_.size();
    for (size_t i = 0; i < reads_.size(); ++i) {
      if (seen.count(reads_[i].id)) continue;
      seen.insert(reads_[i].id);
      if (reads_[i].ready_cycle > env_.now()) continue;
      if (reads_[i].sent > 0 && (!traffic.host_interleave || fixed)) {
        candidates.assign(1, i);
        oldest = i;
        break;
      }
      candidates.push_back(i);
      if (oldest == reads_.size() || reads_[i].ready_cycle < reads_[oldest].ready_cycle) oldest = i;
    }
    if (!candidates.empty()) {
      presenting_ = fixed ? oldest : candidates[random.below(static_cast<uint32_t>(candidates.size()))];
    }
  }
  if (presenting_) {
    const ReadBurst& burst = reads_[*presenting_];
    const uint64_t address = burst.address + 64ull * burst.sent;
    uint8_t data[64];
    memory.read(address, data, 64);
    set_wide(top.m_axi_host_rdata, data);
    top.m_axi_host_rvalid = 1;
    top.m_axi_host_rid = burst.id;
    top.m_axi_host_rresp = read_errors.response(address);
    top.m_axi_host_rlast = burst.sent + 1 == burst.beats;
  } else {
    top.m_axi_host_rvalid = 0;
  }

  awready_ = active && (fixed || random.chance(traffic.host_awready));
  top.m_axi_host_awready = awready_;
  bool data_wanted = false;
  for (const auto& write : writes_) {
    if (write.received < write.beats) data_wanted = true;
  }
  wready_ = active && data_wanted && (fixed || random.chance(traffic.host_wready));
  top.m_axi_host_wready = wready_;

  if (active && !responses_.empty() && responses_.front().ready_cycle <= env_.now()) {
    top.m_axi_host_bvalid = 1;
    top.m_axi_host_bid = responses_.front().id;
    top.m_axi_host_bresp = responses_.front().resp;
  } else {
    top.m_axi_host_bvalid = 0;
  }
}

static bool burst_legal(Env& env, const char* port, uint64_t address, uint32_t len, uint32_t size,
                        uint32_t burst) {
  bool legal = true;
  char text[200];
  if (size != 6 || burst != 1) {
    std::snprintf(text, sizeof text, "%s: size %u burst %u, expected 6 and INCR", port, size, burst);
    env.error(text);
    legal = false;
  }
  if (address % 64) {
    std::snprintf(text, sizeof text, "%s: address 0x%llx not 64-byte aligned", port,
                  static_cast<unsigned long long>(address));
    env.error(text);
    legal = false;
  }
  if ((address % 4096) + 64ull * (len + 1) > 4096) {
    std::snprintf(text, sizeof text, "%s: burst at 0x%llx of %u beats crosses 4 KB", port,
                  static_cast<unsigned long long>(address), len + 1);
    env.error(text);
    legal = false;
  }
  return legal;
}

void HostMemory::sample(Vmsm_top& top) {
  Traffic& traffic = env_.traffic;
  Random& random = env_.random();
  char text[200];
  ar_check_.sample(env_, top.m_axi_host_arvalid, arready_,
                   {top.m_axi_host_arid, top.m_axi_host_araddr, top.m_axi_host_arlen,
                    top.m_axi_host_arsize, top.m_axi_host_arburst});
  aw_check_.sample(env_, top.m_axi_host_awvalid, awready_,
                   {top.m_axi_host_awid, top.m_axi_host_awaddr, top.m_axi_host_awlen,
                    top.m_axi_host_awsize, top.m_axi_host_awburst});
  std::vector<uint64_t> w_payload = wide_payload(top.m_axi_host_wdata);
  w_payload.push_back(top.m_axi_host_wstrb);
  w_payload.push_back(top.m_axi_host_wlast);
  w_check_.sample(env_, top.m_axi_host_wvalid, wready_, w_payload);

  if (top.m_axi_host_arvalid && arready_) {
    ReadBurst burst;
    burst.id = top.m_axi_host_arid;
    burst.address = top.m_axi_host_araddr;
    burst.beats = top.m_axi_host_arlen + 1u;
    burst.ready_cycle = env_.now() + (traffic.host_fixed_latency
                                          ? traffic.host_fixed_cycles
                                          : random.range(traffic.host_latency_min, traffic.host_latency_max));
    burst.order = order_++;
    burst_legal(env_, "host ar", burst.address, top.m_axi_host_arlen, top.m_axi_host_arsize,
                top.m_axi_host_arburst);
    if (burst.id > 4) {
      std::snprintf(text, sizeof text, "host ar: id %u outside the five read streams", burst.id);
      env_.error(text);
    }
    for (uint32_t beat = 0; beat < burst.beats; ++beat) {
      const uint64_t line = burst.address / 64 + beat;
      lines_read.insert(line);
      if (!readable_lines.count(line)) {
        std::snprintf(text, sizeof text, "host ar: read of line 0x%llx that holds no data a job needs",
                      static_cast<unsigned long long>(line * 64));
        env_.error(text);
        break;
      }
    }
    reads_.push_back(burst);
  }

  if (presenting_ && top.m_axi_host_rready) {
    ReadBurst& burst = reads_[*presenting_];
    ++burst.sent;
    ++read_beats;
    if (burst.sent == burst.beats) reads_.erase(reads_.begin() + static_cast<long>(*presenting_));
    presenting_.reset();
  }

  if (top.m_axi_host_awvalid && awready_) {
    WriteBurst write;
    write.id = top.m_axi_host_awid;
    write.address = top.m_axi_host_awaddr;
    write.beats = top.m_axi_host_awlen + 1u;
    burst_legal(env_, "host aw", write.address, top.m_axi_host_awlen, top.m_axi_host_awsize,
                top.m_axi_host_awburst);
    if (write.id != 0) env_.error("host aw: write id is not 0");
    for (uint32_t beat = 0; beat < write.beats; ++beat) {
      const uint64_t address = write.address + 64ull * beat;
      bool inside = false;
      for (const auto& region : writable) {
        if (address >= region.first && address + 64 <= region.second) inside = true;
      }
      if (!inside) {
        std::snprintf(text, sizeof text, "host aw: write to 0x%llx outside every output region",
                      static_cast<unsigned long long>(address));
        env_.error(text);
        break;
      }
    }
    writes_.push_back(write);
  }

  if (top.m_axi_host_wvalid && wready_) {
    auto target = std::find_if(writes_.begin(), writes_.end(),
                               [](const WriteBurst& write) { return write.received < write.beats; });
    if (target == writes_.end()) {
      env_.error("host w: beat with no write address");
    } else {
      const uint64_t address = target->address + 64ull * target->received;
      if (top.m_axi_host_wstrb != ~0ull) env_.error("host w: strobes not all high");
      const bool last = target->received + 1 == target->beats;
      if (bool(top.m_axi_host_wlast) != last) {
        std::snprintf(text, sizeof text, "host w: wlast %u on beat %u of %u", top.m_axi_host_wlast,
                      target->received, target->beats);
        env_.error(text);
      }
      uint8_t data[64];
      get_wide(top.m_axi_host_wdata, data);
      if (write_errors.any(address, 64)) {
        target->error = true;
      } else {
        memory.write(address, data, 64);
      }
      ++write_beats;
      ++target->received;
      if (last) {
        const uint64_t latency =
            traffic.host_fixed_latency ? traffic.host_fixed_cycles : random.range(1, traffic.host_b_latency_max);
        responses_.push_back(Response{target->id, static_cast<uint8_t>(target->error ? 2 : 0), env_.now() + latency});
        writes_.erase(target);
      }
    }
  }

  if (top.m_axi_host_bvalid && top.m_axi_host_bready) responses_.pop_front();
}

// table memory

void TableMemory::reset() {
  reads_.clear();
  ids_.clear();
  presenting_.reset();
  ar_check_.reset();
  aw_pending_.clear();
  w_ahead_.clear();
  responses_.clear();
  write_ids_.clear();
  b_presenting_.reset();
  aw_check_.reset();
  w_check_.reset();
}

void TableMemory::drive() {
  Traffic& traffic = env_.traffic;
  Random& random = env_.random();
  const bool active = !env_.in_reset;
  arready_ = active && (traffic.table_fixed_latency || random.chance(traffic.table_arready));
  *pins_.arready = arready_;

  const bool gap = !traffic.table_fixed_latency && random.chance(traffic.table_rgap);
  if (!presenting_ && active && !gap) {
    std::vector<size_t> candidates;
    std::set<uint32_t> seen;
    size_t oldest = reads_.size();
    for (size_t i = 0; i < reads_.size(); ++i) {
      if (seen.count(reads_[i].id)) continue;
      seen.insert(reads_[i].id);
      if (reads_[i].ready_cycle > env_.now()) continue;
      if (reads_[i].sent > 0 && (!traffic.table_interleave || traffic.table_fixed_latency)) {
        candidates.assign(1, i);
        oldest = reads_.size();
        break;
      }
      candidates.push_back(i);
      if (oldest == reads_.size() || reads_[i].ready_cycle < reads_[oldest].ready_cycle) oldest = i;
    }
    if (!candidates.empty()) {
      if (traffic.table_fixed_latency && oldest < reads_.size()) {
        presenting_ = oldest;
      } else {
        presenting_ = candidates[random.below(static_cast<uint32_t>(candidates.size()))];
      }
    }
  }
  if (presenting_) {
    const ReadBurst& burst = reads_[*presenting_];
    const uint64_t address = burst.address + 64ull * burst.sent;
    uint8_t data[64];
    env_.offchip.read(address, data, 64);
    set_wide(*pins_.rdata, data);
    *pins_.rvalid = 1;
    *pins_.rid = burst.id;
    *pins_.rresp = env_.offchip_errors.response(address);
    *pins_.rlast = burst.sent + 1 == burst.beats;
  } else {
    *pins_.rvalid = 0;
  }

  // write data may come ahead of its address; a few such beats are taken
  constexpr size_t kBeatsAhead = 16;
  const bool fixed = traffic.table_fixed_latency;
  awready_ = active && (fixed || random.chance(traffic.table_awready));
  wready_ = active && w_ahead_.size() < kBeatsAhead && (fixed || random.chance(traffic.table_wready));
  *pins_.awready = awready_;
  *pins_.wready = wready_;
  if (!b_presenting_ && active) {
    std::vector<size_t> ready;
    for (size_t i = 0; i < responses_.size(); ++i) {
      if (responses_[i].ready_cycle <= env_.now()) ready.push_back(i);
    }
    if (!ready.empty()) {
      // across IDs the responses leave in any order
      b_presenting_ = fixed ? ready.front() : ready[random.below(static_cast<uint32_t>(ready.size()))];
    }
  }
  if (b_presenting_ && active) {
    *pins_.bvalid = 1;
    *pins_.bid = responses_[*b_presenting_].id;
    *pins_.bresp = responses_[*b_presenting_].resp;
  } else {
    *pins_.bvalid = 0;
  }
}

void TableMemory::sample() {
  Traffic& traffic = env_.traffic;
  Random& random = env_.random();
  char text[200];
  const std::string name = "tbl" + std::to_string(port_) + " ar";
  ar_check_.sample(env_, *pins_.arvalid, arready_,
                   {*pins_.arid, *pins_.araddr, *pins_.arlen, *pins_.arsize, *pins_.arburst});
  if (*pins_.arvalid && arready_) {
    ReadBurst burst;
    burst.id = *pins_.arid;
    burst.address = *pins_.araddr;
    burst.beats = *pins_.arlen + 1u;
    burst.order = order_++;
    burst.accept_cycle = env_.now();
    uint64_t ready = env_.now() + (traffic.table_fixed_latency
                                       ? traffic.table_fixed_cycles
                                       : random.range(traffic.table_latency_min, traffic.table_latency_max));
    burst.ready_cycle = ready;
    burst_legal(env_, name.c_str(), burst.address, *pins_.arlen, *pins_.arsize, *pins_.arburst);
    if (burst.beats > 16) {
      std::snprintf(text, sizeof text, "%s: row burst of %u beats", name.c_str(), burst.beats);
      env_.error(text);
    }
    if (ids_.count(burst.id)) {
      std::snprintf(text, sizeof text, "%s: id %u reused while outstanding", name.c_str(), burst.id);
      env_.error(text);
    }
    if (msm::table_port(burst.address / 64) != port_) {
      std::snprintf(text, sizeof text, "%s: line 0x%llx belongs to port %u", name.c_str(),
                    static_cast<unsigned long long>(burst.address / 64), msm::table_port(burst.address / 64));
      env_.error(text);
    }
    ids_.insert(burst.id);
    ++bursts;
    reads_.push_back(burst);
    peak_outstanding = std::max<uint32_t>(peak_outstanding, static_cast<uint32_t>(reads_.size()));
  }
  if (presenting_ && *pins_.rready) {
    ReadBurst& burst = reads_[*presenting_];
    ++burst.sent;
    ++beats;
    if (burst.sent == burst.beats) {
      latency_max = std::max(latency_max, env_.now() - burst.accept_cycle);
      ids_.erase(burst.id);
      reads_.erase(reads_.begin() + static_cast<long>(*presenting_));
    }
    presenting_.reset();
  }

  const std::string prefix = "tbl" + std::to_string(port_);
  aw_check_.sample(env_, *pins_.awvalid, awready_,
                   {*pins_.awid, *pins_.awaddr, *pins_.awlen, *pins_.awsize, *pins_.awburst});
  std::vector<uint64_t> w_payload = wide_payload(*pins_.wdata);
  w_payload.push_back(*pins_.wstrb);
  w_payload.push_back(*pins_.wlast);
  w_check_.sample(env_, *pins_.wvalid, wready_, w_payload);
  const bool b_valid = *pins_.bvalid;

  if (*pins_.awvalid && awready_) {
    TableWrite write;
    write.id = *pins_.awid;
    write.address = *pins_.awaddr;
    write.beats = *pins_.awlen + 1u;
    const std::string name = prefix + " aw";
    burst_legal(env_, name.c_str(), write.address, *pins_.awlen, *pins_.awsize, *pins_.awburst);
    if (write.beats > 16) {
      std::snprintf(text, sizeof text, "%s: write burst of %u beats", name.c_str(), write.beats);
      env_.error(text);
    }
    if (write_ids_.count(write.id)) {
      std::snprintf(text, sizeof text, "%s: write id %u reused while outstanding", name.c_str(), write.id);
      env_.error(text);
    }
    if (msm::table_port(write.address / 64) != port_) {
      std::snprintf(text, sizeof text, "%s: line 0x%llx belongs to port %u", name.c_str(),
                    static_cast<unsigned long long>(write.address / 64), msm::table_port(write.address / 64));
      env_.error(text);
    }
    write_ids_.insert(write.id);
    peak_write_ids = std::max<uint32_t>(peak_write_ids, static_cast<uint32_t>(write_ids_.size()));
    ++write_bursts;
    aw_pending_.push_back(write);
  }
  if (*pins_.wvalid && wready_) {
    WriteBeat beat;
    get_wide(*pins_.wdata, beat.data.data());
    beat.strobe = *pins_.wstrb;
    beat.last = *pins_.wlast;
    w_ahead_.push_back(beat);
  }
  pair_write_data();

  if (b_presenting_ && b_valid && *pins_.bready) {
    const WriteResponse response = responses_[*b_presenting_];
    responses_.erase(responses_.begin() + static_cast<long>(*b_presenting_));
    b_presenting_.reset();
    write_ids_.erase(response.id);
    ++write_responses;
    env_.note_write_response(port_, response.id);
  }
}

// beats are given to the accepted write addresses in order; a burst with
// all its beats is stored (unless its response is an error) and answered
void TableMemory::pair_write_data() {
  char text[200];
  while (!aw_pending_.empty() && !w_ahead_.empty()) {
    TableWrite& write = aw_pending_.front();
    const WriteBeat beat = w_ahead_.front();
    w_ahead_.pop_front();
    const bool last = write.data.size() + 1 == write.beats;
    if (beat.last != last) {
      std::snprintf(text, sizeof text, "tbl%u w: wlast %u on beat %zu of a %u-beat burst at 0x%llx", port_,
                    beat.last ? 1u : 0u, write.data.size(), write.beats,
                    static_cast<unsigned long long>(write.address));
      env_.error(text);
    }
    write.data.push_back(beat.data);
    write.strobes.push_back(beat.strobe);
    if (!last) continue;

    for (uint32_t b = 0; b < write.beats && !write.resp; ++b) {
      write.resp = env_.offchip_write_errors.response(write.address + 64ull * b);
    }
    env_.note_table_write(port_, write);
    if (!write.resp) {
      for (uint32_t b = 0; b < write.beats; ++b) {
        env_.offchip.write_masked(write.address + 64ull * b, write.data[b].data(), write.strobes[b], 64);
      }
    }
    Traffic& traffic = env_.traffic;
    const uint64_t latency = traffic.table_fixed_latency
                                 ? traffic.table_fixed_cycles
                                 : env_.random().range(traffic.table_b_latency_min, traffic.table_b_latency_max);
    responses_.push_back(WriteResponse{write.id, write.resp, env_.now() + latency});
    aw_pending_.pop_front();
  }
}

// register port

void RegisterDriver::reset() {
  write_ = nullptr;
  read_ = nullptr;
  b_check_.reset();
  r_check_.reset();
}

void RegisterDriver::start(Access* access, bool immediate) {
  // both delays are drawn for either kind, so the random sequence does not
  // depend on the mix of accesses
  const uint32_t address_delay = immediate ? 0 : env_.random().below(3);
  const uint32_t data_delay = immediate ? 0 : env_.random().below(3);
  if (access->write) {
    if (write_) env_.error("axil: a write started while another is outstanding");
    write_ = access;
    aw_sent_ = false;
    w_sent_ = false;
    aw_delay_ = address_delay;
    w_delay_ = data_delay;
  } else {
    if (read_) env_.error("axil: a read started while another is outstanding");
    read_ = access;
    ar_sent_ = false;
    ar_delay_ = address_delay;
  }
}

void RegisterDriver::drive(Vmsm_top& top) {
  const bool active = !env_.in_reset;
  top.s_axil_awvalid = 0;
  top.s_axil_wvalid = 0;
  top.s_axil_arvalid = 0;
  bready_ = active && env_.random().chance(env_.traffic.axil_ready);
  rready_ = active && env_.random().chance(env_.traffic.axil_ready);
  top.s_axil_bready = bready_;
  top.s_axil_rready = rready_;
  if (!active) return;
  if (write_) {
    if (!aw_sent_) {
      if (aw_delay_) {
        --aw_delay_;
      } else {
        top.s_axil_awvalid = 1;
        top.s_axil_awaddr = write_->address;
      }
    }
    if (!w_sent_) {
      if (w_delay_) {
        --w_delay_;
      } else {
        top.s_axil_wvalid = 1;
        top.s_axil_wdata = write_->data;
        top.s_axil_wstrb = write_->strobe;
      }
    }
  }
  if (read_ && !ar_sent_) {
    if (ar_delay_) {
      --ar_delay_;
    } else {
      top.s_axil_arvalid = 1;
      top.s_axil_araddr = read_->address;
    }
  }
}

void RegisterDriver::sample(Vmsm_top& top) {
  b_check_.sample(env_, top.s_axil_bvalid, bready_, {top.s_axil_bresp});
  r_check_.sample(env_, top.s_axil_rvalid, rready_, {top.s_axil_rdata, top.s_axil_rresp});
  const bool b_fire = top.s_axil_bvalid && bready_;
  const bool r_fire = top.s_axil_rvalid && rready_;
  if (write_) {
    if (top.s_axil_awvalid && top.s_axil_awready) aw_sent_ = true;
    if (top.s_axil_wvalid && top.s_axil_wready) w_sent_ = true;
    if (b_fire) {
      if (!aw_sent_ || !w_sent_) env_.error("axil: write response before address and data");
      write_->resp = top.s_axil_bresp;
      write_->done = true;
      write_ = nullptr;
    }
  } else if (b_fire) {
    env_.error("axil: write response with no write outstanding");
  }
  if (read_) {
    if (top.s_axil_arvalid && top.s_axil_arready) ar_sent_ = true;
    if (r_fire) {
      if (!ar_sent_) env_.error("axil: read data before the address");
      read_->resp = top.s_axil_rresp;
      read_->read_data = top.s_axil_rdata;
      read_->done = true;
      read_ = nullptr;
    }
  } else if (r_fire) {
    env_.error("axil: read data with no read outstanding");
  }
}

// load port

void LoadDriver::reset() {
  aw_queue_.clear();
  w_queue_.clear();
  b_queue_.clear();
  ar_queue_.clear();
  r_queue_.clear();
  w_sent_ = 0;
  r_received_ = 0;
  wvalid_ = false;
  b_check_.reset();
  r_check_.reset();
}

void LoadDriver::start(Burst* burst) {
  burst->done = false;
  burst->resp = 0;
  burst->beat_resp.clear();
  if (burst->write) {
    aw_queue_.push_back(burst);
    w_queue_.push_back(burst);
  } else {
    burst->data.clear();
    ar_queue_.push_back(burst);
  }
}

void LoadDriver::drive(Vmsm_top& top) {
  const bool active = !env_.in_reset;
  Random& random = env_.random();
  top.s_axi_load_awvalid = 0;
  top.s_axi_load_arvalid = 0;
  bready_ = active && random.chance(env_.traffic.load_ready);
  rready_ = active && random.chance(env_.traffic.load_ready);
  top.s_axi_load_bready = bready_;
  top.s_axi_load_rready = rready_;
  if (!active) {
    wvalid_ = false;
    top.s_axi_load_wvalid = 0;
    return;
  }
  if (!aw_queue_.empty()) {
    const Burst& write = *aw_queue_.front();
    top.s_axi_load_awvalid = 1;
    top.s_axi_load_awid = write.id;
    top.s_axi_load_awaddr = write.address;
    top.s_axi_load_awlen = write.beats - 1;
    top.s_axi_load_awsize = write.size;
    top.s_axi_load_awburst = write.burst;
  }
  // write data may run ahead of its address, as AXI allows
  if (!w_queue_.empty()) {
    const Burst& write = *w_queue_.front();
    if (!wvalid_) wvalid_ = random.chance(env_.traffic.load_ready);
    if (wvalid_) {
      set_wide(top.s_axi_load_wdata, write.data[w_sent_].data());
      top.s_axi_load_wstrb = write.strobes[w_sent_];
      top.s_axi_load_wlast = w_sent_ + 1 == write.beats;
    }
  } else {
    wvalid_ = false;
  }
  top.s_axi_load_wvalid = wvalid_;
  if (!ar_queue_.empty()) {
    const Burst& read = *ar_queue_.front();
    top.s_axi_load_arvalid = 1;
    top.s_axi_load_arid = read.id;
    top.s_axi_load_araddr = read.address;
    top.s_axi_load_arlen = read.beats - 1;
    top.s_axi_load_arsize = read.size;
    top.s_axi_load_arburst = read.burst;
  }
}

void LoadDriver::sample(Vmsm_top& top) {
  b_check_.sample(env_, top.s_axi_load_bvalid, bready_, {top.s_axi_load_bid, top.s_axi_load_bresp});
  std::vector<uint64_t> r_payload = wide_payload(top.s_axi_load_rdata);
  r_payload.push_back(top.s_axi_load_rid);
  r_payload.push_back(top.s_axi_load_rresp);
  r_payload.push_back(top.s_axi_load_rlast);
  r_check_.sample(env_, top.s_axi_load_rvalid, rready_, r_payload);
  char text[160];
  if (!aw_queue_.empty() && top.s_axi_load_awvalid && top.s_axi_load_awready) {
    b_queue_.push_back(aw_queue_.front());
    aw_queue_.pop_front();
    peak_writes = std::max(peak_writes, b_queue_.size());
  }
  if (!w_queue_.empty() && wvalid_ && top.s_axi_load_wready) {
    wvalid_ = false;
    if (++w_sent_ == w_queue_.front()->beats) {
      w_queue_.pop_front();
      w_sent_ = 0;
    }
  }
  if (top.s_axi_load_bvalid && bready_) {
    if (b_queue_.empty()) {
      env_.error("load b: response with no write outstanding");
    } else {
      Burst& write = *b_queue_.front();
      const bool data_done = std::find(w_queue_.begin(), w_queue_.end(), &write) == w_queue_.end();
      if (!data_done) env_.error("load b: response before the last beat");
      if (top.s_axi_load_bid != write.id) {
        std::snprintf(text, sizeof text, "load b: bid 0x%02x, expected 0x%02x of the oldest write", top.s_axi_load_bid,
                      write.id);
        env_.error(text);
      }
      write.resp = top.s_axi_load_bresp;
      write.done = true;
      b_queue_.pop_front();
    }
  }
  if (!ar_queue_.empty() && top.s_axi_load_arvalid && top.s_axi_load_arready) {
    r_queue_.push_back(ar_queue_.front());
    ar_queue_.pop_front();
    peak_reads = std::max(peak_reads, r_queue_.size());
  }
  if (top.s_axi_load_rvalid && rready_) {
    if (r_queue_.empty()) {
      env_.error("load r: data with no read outstanding");
    } else {
      Burst& read = *r_queue_.front();
      if (top.s_axi_load_rid != read.id) {
        std::snprintf(text, sizeof text, "load r: rid 0x%02x, expected 0x%02x of the oldest read", top.s_axi_load_rid,
                      read.id);
        env_.error(text);
      }
      const bool last = r_received_ + 1 == read.beats;
      if (bool(top.s_axi_load_rlast) != last) env_.error("load r: rlast on the wrong beat");
      Line line;
      get_wide(top.s_axi_load_rdata, line.data());
      read.data.push_back(line);
      read.beat_resp.push_back(top.s_axi_load_rresp);
      read.resp = std::max<uint8_t>(read.resp, top.s_axi_load_rresp);
      ++r_received_;
      if (last) {
        read.done = true;
        r_queue_.pop_front();
        r_received_ = 0;
      }
    }
  }
}

// stream sink

void StreamSink::reset() {
  expected_.clear();
  packet_data_.clear();
  stall_cycles = 0;
  beat_ = 0;
  t_check_.reset();
}

void StreamSink::drive(Vmsm_top& top) {
  tready_ = !env_.in_reset && !hold && env_.random().chance(env_.traffic.stream_tready);
  top.m_axis_out_tready = tready_;
}

void StreamSink::sample(Vmsm_top& top) {
  std::vector<uint64_t> payload = wide_payload(top.m_axis_out_tdata);
  payload.push_back(top.m_axis_out_tkeep);
  payload.push_back(top.m_axis_out_tlast);
  payload.push_back(top.m_axis_out_tuser);
  t_check_.sample(env_, top.m_axis_out_tvalid, tready_, payload);
  if (top.m_axis_out_tvalid && !tready_) ++stall_cycles;
  if (!(top.m_axis_out_tvalid && tready_)) return;
  ++beats;
  char text[300];
  if (expected_.empty()) {
    env_.error("stream: beat with no vector expected");
    return;
  }
  const ExpectedPacket& packet = expected_.front();
  const msm::ExpectedVector& vector = *packet.vector;
  const uint64_t keep = vector.keep(beat_);
  const bool last = beat_ + 1 == vector.beats;
  const uint32_t tuser = msm::tuser_value(packet.tag, vector.poison);
  if (beat_ == 0) packet_tuser_ = top.m_axis_out_tuser;
  if (top.m_axis_out_tuser != tuser) {
    std::snprintf(text, sizeof text, "stream: job %u sample %u position %u beat %u tuser 0x%x, expected 0x%x",
                  packet.tag, vector.sample, vector.position, beat_, top.m_axis_out_tuser, tuser);
    env_.error(text);
  } else if (top.m_axis_out_tuser != packet_tuser_) {
    env_.error("stream: tuser changed inside a packet");
  }
  if (top.m_axis_out_tkeep != keep) {
    std::snprintf(text, sizeof text, "stream: job %u sample %u position %u beat %u tkeep 0x%llx, expected 0x%llx",
                  packet.tag, vector.sample, vector.position, beat_,
                  static_cast<unsigned long long>(top.m_axis_out_tkeep), static_cast<unsigned long long>(keep));
    env_.error(text);
  }
  if (bool(top.m_axis_out_tlast) != last) {
    std::snprintf(text, sizeof text, "stream: job %u sample %u position %u tlast %u on beat %u of %u", packet.tag,
                  vector.sample, vector.position, top.m_axis_out_tlast, beat_, vector.beats);
    env_.error(text);
  }
  uint8_t data[64];
  get_wide(top.m_axis_out_tdata, data);
  const uint8_t* expected = &vector.data[64ull * beat_];
  for (int b = 0; b < 64; ++b) {
    if (data[b] != expected[b]) {
      uint32_t seen_word;
      uint32_t expected_word;
      std::memcpy(&seen_word, data + (b & ~3), 4);
      std::memcpy(&expected_word, expected + (b & ~3), 4);
      std::snprintf(text, sizeof text,
                    "stream: job %u sample %u position %u (table %u, n %u) beat %u byte %d: word 0x%08x, expected "
                    "0x%08x",
                    packet.tag, vector.sample, vector.position, vector.table, vector.length, beat_, b & ~3,
                    seen_word, expected_word);
      env_.error(text);
      if (!described_) {
        described_ = true;
        env_.describe_bag(packet.copy, vector);
      }
      break;
    }
  }
  if (observed_beats_ == 0) std::memcpy(&packet_word_, data, 4);
  if (packet.dump) packet_data_.insert(packet_data_.end(), data, data + 64);
  ++beat_;
  ++observed_beats_;
  if (print_packets && top.m_axis_out_tlast) {
    uint32_t expected_word;
    std::memcpy(&expected_word, vector.data.data(), 4);
    std::printf("  packet @%llu: %u beats tuser 0x%05x word0 0x%08x | expected job %u sample %u position %u table %u "
                "n %u: %u beats tuser 0x%05x word0 0x%08x cause 0x%02x\n",
                static_cast<unsigned long long>(env_.now()), observed_beats_, top.m_axis_out_tuser, packet_word_, packet.tag,
                vector.sample, vector.position, vector.table, vector.length, vector.beats, tuser, expected_word,
                vector.cause);
  }
  if (top.m_axis_out_tlast) observed_beats_ = 0;
  if (beat_ == vector.beats || top.m_axis_out_tlast) {
    if (packet.dump) env_.dump_vector(*packet.dump, packet_data_.data(), packet_data_.size());
    packet_data_.clear();
    beat_ = 0;
    ++vectors;
    rows += packet.rows;
    expected_.pop_front();
  }
}

// environment

Env::Env(uint64_t seed, const std::vector<std::string>& plusargs)
    : registers(model, kMergeWindowReset),
      host(*this),
      sink(*this),
      table0(*this, 0),
      table1(*this, 1),
      axil(*this),
      load(*this),
      tier_lines(kTierLines),
      random_(seed) {
  context_ = std::make_unique<VerilatedContext>();
  std::vector<const char*> argv{"tb"};
  for (const auto& arg : plusargs) argv.push_back(arg.c_str());
  context_->commandArgs(static_cast<int>(argv.size()), argv.data());
  context_->randReset(2);
  context_->randSeed(static_cast<int>(seed & 0x7FFFFFFF));
  top_ = std::make_unique<Vmsm_top>(context_.get(), "top");
  Vmsm_top& t = *top_;
#define TB_TABLE_PINS(p)                                                                                        \
  TablePins {                                                                                                   \
    &t.m_axi_##p##_arid, &t.m_axi_##p##_araddr, &t.m_axi_##p##_arlen, &t.m_axi_##p##_arsize,                    \
        &t.m_axi_##p##_arburst, &t.m_axi_##p##_arvalid, &t.m_axi_##p##_arready, &t.m_axi_##p##_rid,             \
        &t.m_axi_##p##_rdata, &t.m_axi_##p##_rresp, &t.m_axi_##p##_rlast, &t.m_axi_##p##_rvalid,                \
        &t.m_axi_##p##_rready, &t.m_axi_##p##_awid, &t.m_axi_##p##_awaddr, &t.m_axi_##p##_awlen,                \
        &t.m_axi_##p##_awsize, &t.m_axi_##p##_awburst, &t.m_axi_##p##_awvalid, &t.m_axi_##p##_awready,          \
        &t.m_axi_##p##_wdata, &t.m_axi_##p##_wstrb, &t.m_axi_##p##_wlast, &t.m_axi_##p##_wvalid,                \
        &t.m_axi_##p##_wready, &t.m_axi_##p##_bid, &t.m_axi_##p##_bresp, &t.m_axi_##p##_bvalid,                 \
        &t.m_axi_##p##_bready                                                                                   \
  }
  table0.bind(TB_TABLE_PINS(tbl0));
  table1.bind(TB_TABLE_PINS(tbl1));
#undef TB_TABLE_PINS
  tier.resize(tier_lines);
  model = msm::ReferenceModel(tier_lines);
  model.set_table_decoder(msm::decode_table);
  model.set_backward_decoder(msm::decode_backward_table);
  t.i_clk = 0;
  t.i_rst_n = 0;
  for (const auto& arg : plusargs) {
    if (arg.rfind("+set=", 0) == 0) parse_settings(arg.substr(5));
    if (arg == "+fp8=0") fp8_draws = false;
    if (arg.rfind("+reset_cycles=", 0) == 0) {
      reset_length = static_cast<uint32_t>(std::strtoul(arg.c_str() + 14, nullptr, 10));
      if (reset_length == 0) error("+reset_cycles must be at least 1");
    }
  }
  for (const auto& arg : plusargs) {
    if (arg.rfind("+pooldump=", 0) == 0) {
      pool_dump_ = std::make_unique<PoolDump>();
      if (!pool_dump_->open(arg.substr(10))) error("pool dump: " + pool_dump_->error());
    }
    if (arg.rfind("+graddump=", 0) == 0) {
      grad_dump_ = std::make_unique<GradDump>();
      if (!grad_dump_->open(arg.substr(10))) error("gradient dump: " + grad_dump_->error());
      model.collect_gradients = true;
    }
  }
#if VM_TRACE
  // port-level waveform on request: +trace=FILE
  for (const auto& arg : plusargs) {
    if (arg.rfind("+trace=", 0) == 0) {
      context_->traceEverOn(true);
      trace_ = std::make_unique<VerilatedVcdC>();
      top_->trace(trace_.get(), 1);
      trace_->open(arg.substr(7).c_str());
    }
  }
#endif
}

void Env::parse_settings(const std::string& text) {
  // register settings written by start(), and the error rates of the random tests
  static const std::set<std::string> read_by_tests{
      "full_credit",    "merge_window",     "sched_margin",     "index_oob_rate",  "csr_error_rate",
      "row_error_rate", "offsets_error_rate", "write_error_rate", "tlist_error_rate", "ecc_single_rate",
      "ecc_double_rate"};
  size_t start = 0;
  while (start < text.size()) {
    const size_t comma = text.find(',', start);
    const size_t end = comma == std::string::npos ? text.size() : comma;
    const std::string item = text.substr(start, end - start);
    start = end + 1;
    const size_t equals = item.find('=');
    char* parsed_end = nullptr;
    const std::string name = item.substr(0, equals);
    const double value = equals == std::string::npos ? 0.0 : std::strtod(item.c_str() + equals + 1, &parsed_end);
    if (equals == std::string::npos || parsed_end == item.c_str() + equals + 1 || *parsed_end != '\0') {
      error("setting '" + item + "' is not NAME=VALUE");
      continue;
    }
    settings_[name] = value;
    const std::map<std::string, uint32_t*> counts{
        {"host_latency_min", &traffic.host_latency_min},   {"host_latency_max", &traffic.host_latency_max},
        {"host_b_latency_max", &traffic.host_b_latency_max}, {"host_fixed_cycles", &traffic.host_fixed_cycles},
        {"table_latency_min", &traffic.table_latency_min}, {"table_latency_max", &traffic.table_latency_max},
        {"table_fixed_cycles", &traffic.table_fixed_cycles}, {"table_b_latency_min", &traffic.table_b_latency_min},
        {"table_b_latency_max", &traffic.table_b_latency_max}};
    const std::map<std::string, double*> shares{
        {"host_arready", &traffic.host_arready},   {"host_rgap", &traffic.host_rgap},
        {"host_awready", &traffic.host_awready},   {"host_wready", &traffic.host_wready},
        {"table_arready", &traffic.table_arready}, {"table_rgap", &traffic.table_rgap},
        {"stream_tready", &traffic.stream_tready}, {"axil_ready", &traffic.axil_ready},
        {"load_ready", &traffic.load_ready},       {"table_awready", &traffic.table_awready},
        {"table_wready", &traffic.table_wready}};
    const std::map<std::string, bool*> flags{{"host_interleave", &traffic.host_interleave},
                                             {"host_fixed_latency", &traffic.host_fixed_latency},
                                             {"table_interleave", &traffic.table_interleave},
                                             {"table_fixed_latency", &traffic.table_fixed_latency}};
    if (counts.count(name)) {
      uint32_t* field = counts.at(name);
      const uint32_t held = static_cast<uint32_t>(value);
      traffic_settings_.push_back([field, held] { *field = held; });
    } else if (shares.count(name)) {
      // a ready or valid share of 0 would stall the port for good
      if (value > 1.0 || (value <= 0.0 && name.find("gap") == std::string::npos)) {
        error("setting " + name + " must lie in 0 to 1 and above 0 unless a gap");
      }
      double* field = shares.at(name);
      traffic_settings_.push_back([field, value] { *field = value; });
    } else if (flags.count(name)) {
      bool* field = flags.at(name);
      const bool held = value != 0.0;
      traffic_settings_.push_back([field, held] { *field = held; });
    } else if (!read_by_tests.count(name)) {
      error("unknown setting " + name);
    }
  }
  for (const auto& bounds : {std::pair<const char*, const char*>{"host_latency_min", "host_latency_max"},
                             std::pair<const char*, const char*>{"table_latency_min", "table_latency_max"},
                             std::pair<const char*, const char*>{"table_b_latency_min", "table_b_latency_max"}}) {
    const double low = setting(bounds.first, 1.0);
    const double high = setting(bounds.second, 1e9);
    if (low > high) error(std::string("setting ") + bounds.first + " above " + bounds.second);
  }
}

double Env::setting(const std::string& name, double fallback) const {
  const auto found = settings_.find(name);
  return found == settings_.end() ? fallback : found->second;
}

uint32_t Env::apply_register_settings(uint32_t ctrl) {
  if (setting("full_credit", 0) != 0) ctrl |= msm::reg::kCtrlFullCredit;
  if (!register_settings_due_) return ctrl;
  register_settings_due_ = false;
  if (has_setting("merge_window")) {
    write_checked(msm::reg::kMergeWindow, static_cast<uint32_t>(setting("merge_window", 0)));
  }
  if (has_setting("sched_margin")) {
    write_checked(msm::reg::kSchedMargin, static_cast<uint32_t>(setting("sched_margin", 0)));
  }
  return ctrl;
}

void Env::check_register_settings() {
  // both counts sit in bits 10:0
  constexpr uint32_t kCountMask = 0x7FF;
  std::string held;
  auto compare = [&](const char* name, uint32_t address, uint32_t mask) {
    if (!has_setting(name)) return;
    const uint32_t wanted = static_cast<uint32_t>(setting(name, 0)) & mask;
    const uint32_t seen = read(address) & mask;
    held += std::string(held.empty() ? "" : ", ") + name + " " + std::to_string(seen);
    if (seen != wanted) {
      error(std::string("setting ") + name + " reads " + std::to_string(seen) + " after reset " +
            std::to_string(resets_) + ", expected " + std::to_string(wanted));
    }
  };
  compare("merge_window", msm::reg::kMergeWindow, kCountMask);
  compare("sched_margin", msm::reg::kSchedMargin, kCountMask);
  if (has_setting("full_credit")) {
    const uint32_t wanted = setting("full_credit", 0) != 0 ? msm::reg::kCtrlFullCredit : 0;
    const uint32_t seen = read(msm::reg::kCtrl) & msm::reg::kCtrlFullCredit;
    held += std::string(held.empty() ? "" : ", ") + "full_credit " + (seen ? "1" : "0");
    if (seen != wanted) {
      error("setting full_credit reads " + std::string(seen ? "1" : "0") + " after reset " + std::to_string(resets_));
    }
  }
  if (!held.empty()) reporter.note("settings after reset " + std::to_string(resets_) + ": " + held);
}

Env::~Env() {
#if VM_TRACE
  if (trace_) trace_->close();
#endif
  if (top_) top_->final();
#if VM_COVERAGE
  if (context_) context_->coveragep()->write();
#endif
}

void Env::check_reset_outputs() {
  Vmsm_top& t = *top_;
  const std::pair<const char*, bool> outputs[] = {
      {"s_axil_awready", t.s_axil_awready},         {"s_axil_wready", t.s_axil_wready},
      {"s_axil_bvalid", t.s_axil_bvalid},           {"s_axil_arready", t.s_axil_arready},
      {"s_axil_rvalid", t.s_axil_rvalid},           {"m_axi_host_arvalid", t.m_axi_host_arvalid},
      {"m_axi_host_rready", t.m_axi_host_rready},   {"m_axi_host_awvalid", t.m_axi_host_awvalid},
      {"m_axi_host_wvalid", t.m_axi_host_wvalid},   {"m_axi_host_bready", t.m_axi_host_bready},
      {"m_axi_tbl0_arvalid", t.m_axi_tbl0_arvalid}, {"m_axi_tbl0_rready", t.m_axi_tbl0_rready},
      {"m_axi_tbl1_arvalid", t.m_axi_tbl1_arvalid}, {"m_axi_tbl1_rready", t.m_axi_tbl1_rready},
      {"s_axi_load_awready", t.s_axi_load_awready}, {"s_axi_load_wready", t.s_axi_load_wready},
      {"s_axi_load_bvalid", t.s_axi_load_bvalid},   {"s_axi_load_arready", t.s_axi_load_arready},
      {"s_axi_load_rvalid", t.s_axi_load_rvalid},   {"m_axis_out_tvalid", t.m_axis_out_tvalid},
      {"o_irq", t.o_irq},
      {"m_axi_tbl0_awvalid", t.m_axi_tbl0_awvalid}, {"m_axi_tbl0_wvalid", t.m_axi_tbl0_wvalid},
      {"m_axi_tbl0_bready", t.m_axi_tbl0_bready},   {"m_axi_tbl1_awvalid", t.m_axi_tbl1_awvalid},
      {"m_axi_tbl1_wvalid", t.m_axi_tbl1_wvalid},   {"m_axi_tbl1_bready", t.m_axi_tbl1_bready},
  };
  std::string high;
  for (const auto& [name, value] : outputs) {
    if (value) high += std::string(high.empty() ? "" : ", ") + name;
  }
  if (!high.empty()) {
    error("reset: high in reset cycle " + std::to_string(reset_cycles_) + " with i_rst_n low: " + high);
  }
}

void Env::cycle() {
  if (cycle_ >= watchdog) {
    if (cycle_ == watchdog) error("watchdog: test exceeded its cycle budget");
    throw std::runtime_error("watchdog");
  }
  for (const auto& hold : traffic_settings_) hold();
  Vmsm_top& t = *top_;
  host.drive(t);
  table0.drive();
  table1.drive();
  axil.drive(t);
  load.drive(t);
  sink.drive(t);
  if (extra_inputs) extra_inputs(t);
  t.i_rst_n = in_reset ? 0 : 1;
  t.i_clk = 0;
  t.eval();
  if (extra_outputs) extra_outputs(t);
  if (in_reset) {
    // the peers sample the outputs at the next edge, so they must be low from
    // the cycle in which i_rst_n falls, before any edge has seen it
    check_reset_outputs();
    ++reset_cycles_;
  } else {
    host.sample(t);
    table0.sample();
    table1.sample();
    axil.sample(t);
    load.sample(t);
    sink.sample(t);
  }
#if VM_TRACE
  if (trace_) trace_->dump(2 * cycle_);
#endif
  t.i_clk = 1;
  t.eval();
#if VM_TRACE
  if (trace_) trace_->dump(2 * cycle_ + 1);
#endif
  context_->timeInc(1);
  ++cycle_;
}

void Env::run(uint64_t cycles) {
  for (uint64_t i = 0; i < cycles; ++i) cycle();
}

bool Env::wait_until(const std::function<bool()>& condition, uint64_t limit, const char* what) {
  for (uint64_t i = 0; i < limit; ++i) {
    if (condition()) return true;
    cycle();
  }
  if (condition()) return true;
  error(std::string("timeout waiting for ") + what);
  throw std::runtime_error("timeout");
}

void Env::reset_all(uint32_t cycles) {
  in_reset = true;
  register_settings_due_ = true;
  ++resets_;
  reset_cycles_ = 0;
  host.reset();
  table0.reset();
  table1.reset();
  axil.reset();
  load.reset();
  sink.reset();
  registers.reset();
  jobs.erase(jobs.begin() + static_cast<long>(jobs_done), jobs.end());
  expected_errors = 0;
  expected_bags = 0;
  expected_rows_on = 0;
  expected_rows_off = 0;
  expected_rows_updated = 0;
  expected_rows_skipped = 0;
  expected_writes = {0, 0};
  write_owner_.clear();
  expected_log.clear();
  log_seen.clear();
  expected_ecc_uncorr = 0;
  ecc_corr_min = 0;
  ecc_corr_max = 0;
  ecc_addr = 0;
  ecc_addr_candidates.clear();
  ecc_addr_certain = false;
  staged_jobs = 0;
  for (TableMemory* port : {&table0, &table1}) {
    port->beats = 0;
    port->bursts = 0;
    port->write_bursts = 0;
    port->write_responses = 0;
  }
  run(cycles);
  in_reset = false;
  reset_release_ = cycle_;
}

void Env::reset_block_alone(uint32_t cycles) {
  if (host.outstanding() || table0.outstanding() || table1.outstanding() || axil.busy() || load.busy()) {
    error("reset alone: a transaction is outstanding on a port");
  }
  reset_all(cycles);
}

uint8_t Env::write(uint32_t address, uint32_t data, uint8_t strobe) {
  RegisterDriver::Access access;
  access.write = true;
  access.address = address;
  access.data = data;
  access.strobe = strobe;
  axil.start(&access);
  wait_until([&] { return access.done; }, 20000, "register write response");
  return access.resp;
}

uint32_t Env::read(uint32_t address, uint8_t* resp) {
  RegisterDriver::Access access;
  access.address = address;
  axil.start(&access);
  wait_until([&] { return access.done; }, 20000, "register read data");
  if (resp) *resp = access.resp;
  return access.read_data;
}

uint8_t Env::write_checked(uint32_t address, uint32_t data, uint8_t strobe) {
  const bool settings_due = address == msm::reg::kCtrl && register_settings_due_;
  if (address == msm::reg::kCtrl) data = apply_register_settings(data);
  const uint8_t predicted = registers.write(address, data, strobe);
  const uint8_t seen = write(address, data, strobe);
  if (settings_due && seen == msm::reg::kOkay) check_register_settings();
  if (seen == predicted) return seen;
  if (predicted == msm::reg::kSlvErr && seen == msm::reg::kOkay) {
    // a job may have completed since the consumer index was last read,
    // freeing the entry or copy: accept only if it did
    poll_consumer();
    if (registers.write(address, data, strobe) == msm::reg::kOkay) return seen;
  }
  char text[160];
  std::snprintf(text, sizeof text, "register write 0x%04x <- 0x%08x strobe %x: response %u, expected %u", address,
                data, strobe, seen, predicted);
  error(text);
  return seen;
}

void Env::read_checked(uint32_t address) {
  std::optional<uint32_t> expected;
  const uint8_t predicted = registers.read(address, expected);
  uint8_t resp = 0;
  const uint32_t data = read(address, &resp);
  char text[160];
  if (resp != predicted) {
    std::snprintf(text, sizeof text, "register read 0x%04x: response %u, expected %u", address, resp, predicted);
    error(text);
  }
  if (expected && data != *expected) {
    std::snprintf(text, sizeof text, "register read 0x%04x: 0x%08x, expected 0x%08x", address, data, *expected);
    error(text);
  }
}

bool Env::commit_map(unsigned copy, unsigned table, const msm::MapEntry& entry, bool expect_ok) {
  poll_consumer();
  write_checked(msm::reg::kMapMeta, msm::encode_map_meta(entry));
  const auto words = msm::encode_map_word(entry);
  for (unsigned w = 0; w < msm::reg::kStageWords; ++w) write_checked(msm::reg::kMapStage + 4 * w, words[w]);
  const uint32_t command = table | (copy << 8) | msm::reg::kMapCmdWrite;
  const uint8_t resp = write_checked(msm::reg::kMapCmd, command);
  if (expect_ok && resp != msm::reg::kOkay) error("map commit refused");
  return resp == msm::reg::kOkay;
}

uint8_t Env::load_write(uint32_t address, const std::vector<Line>& data, const std::vector<uint64_t>& strobes,
                        uint32_t size, uint32_t burst_type) {
  LoadDriver::Burst burst;
  burst.write = true;
  burst.id = random_.below(256);
  burst.address = address;
  burst.beats = static_cast<uint32_t>(data.size());
  burst.size = size;
  burst.burst = burst_type;
  burst.data = data;
  burst.strobes = strobes;
  load.start(&burst);
  wait_until([&] { return burst.done; }, 200000, "load write response");
  note_load_write(burst);
  return burst.resp;
}

uint8_t Env::note_load_write(const LoadDriver::Burst& burst) {
  char text[160];
  if (burst.size != 6 || burst.burst != 1) {
    if (burst.resp != msm::reg::kSlvErr) {
      std::snprintf(text, sizeof text, "load write id 0x%02x of size %u type %u: response %u, expected SLVERR",
                    burst.id, burst.size, burst.burst, burst.resp);
      error(text);
    }
    return msm::reg::kSlvErr;
  }
  bool beyond = false;
  bool discarded = false;
  for (uint32_t beat = 0; beat < burst.beats; ++beat) {
    const uint64_t line = (burst.address & ~63ull) / 64 + beat;
    if (line >= tier_lines) {
      beyond = true;
      continue;
    }
    const uint32_t tier_line = static_cast<uint32_t>(line);
    const msm::TierAccess access = tier.write_line(tier_line, burst.data[beat].data(), burst.strobes[beat]);
    note_tier_access(tier_line, access);
    if (!tier.correctable(tier_line)) ecc_unread.erase(tier_line);
    discarded = discarded || access.discarded;
  }
  const uint8_t expected = beyond ? msm::reg::kDecErr : discarded ? msm::reg::kSlvErr : msm::reg::kOkay;
  if (burst.resp != expected) {
    std::snprintf(text, sizeof text, "load write id 0x%02x at 0x%x: response %u, expected %u", burst.id,
                  burst.address, burst.resp, expected);
    error(text);
  }
  return expected;
}

void Env::check_load_read(const LoadDriver::Burst& burst) {
  char text[160];
  if (burst.data.size() != burst.beats) {
    error("load read: " + std::to_string(burst.data.size()) + " beats of " + std::to_string(burst.beats));
    return;
  }
  for (uint32_t beat = 0; beat < burst.beats; ++beat) {
    const uint64_t line = (burst.address & ~63ull) / 64 + beat;
    const bool inside = line < tier_lines;
    Line expected{};
    msm::TierAccess access;
    if (inside) {
      access = tier.read_line(static_cast<uint32_t>(line), expected.data());
      note_tier_access(static_cast<uint32_t>(line), access);
    }
    const uint8_t expected_resp =
        !inside ? msm::reg::kDecErr : access.uncorrectable ? msm::reg::kSlvErr : msm::reg::kOkay;
    if (burst.beat_resp[beat] != expected_resp) {
      std::snprintf(text, sizeof text, "load read id 0x%02x line %llu: resp %u, expected %u", burst.id,
                    static_cast<unsigned long long>(line), burst.beat_resp[beat], expected_resp);
      error(text);
    }
    if (std::memcmp(burst.data[beat].data(), expected.data(), 64) != 0) {
      std::snprintf(text, sizeof text, "load read id 0x%02x beat %u (line %llu): data differs from what was written",
                    burst.id, beat, static_cast<unsigned long long>(line));
      error(text);
    }
  }
}

void Env::read_back(uint32_t first_line, uint32_t beats) {
  LoadDriver::Burst burst;
  burst.id = random_.below(256);
  burst.address = first_line * 64;
  burst.beats = beats;
  load.start(&burst);
  wait_until([&] { return burst.done; }, 20000, "load read");
  check_load_read(burst);
}

void Env::inject_ecc(uint32_t line, unsigned word, unsigned bit) {
  backdoor.flip(line, word, bit);
  tier.flip(line, word, bit);
  if (tier.correctable(line)) {
    ecc_unread.insert(line);
  } else {
    ecc_unread.erase(line);
  }
}

void Env::note_tier_read(uint32_t line, uint32_t reads) {
  msm::TierAccess access;
  access.read = true;
  access.corrected = tier.correctable(line);
  access.uncorrectable = tier.uncorrectable(line);
  note_tier_access(line, access, reads);
}

void Env::note_tier_access(uint32_t line, const msm::TierAccess& access, uint32_t reads) {
  if (!access.read) return;
  if (access.uncorrectable) expected_ecc_uncorr += reads;
  if (!access.corrected) return;
  ecc_corr_max += reads;
  if (ecc_unread.erase(line)) {
    ++ecc_corr_min;
    ecc_addr_certain = true;
  }
  ecc_addr_candidates.insert(line);
}

bool Env::stored_line_matches(uint32_t line, bool scrubbed) {
  const RawLine raw = backdoor.read(line);
  const uint8_t* bytes = tier.line(line);
  for (unsigned w = 0; w < msm::kWordsPerLine; ++w) {
    msm::WordFlips flips = tier.flips(line, w);
    if (scrubbed && flips.state() == msm::WordState::kCorrectable) flips = msm::WordFlips{};
    uint64_t data = 0;
    for (unsigned b = 0; b < 8; ++b) data |= uint64_t{bytes[8 * w + b]} << (8 * b);
    if (raw.data[w] != (data ^ flips.data)) return false;
    if (raw.check[w] != (msm::secded_check(data) ^ flips.check)) return false;
  }
  return true;
}

void Env::settle_scrubs(bool expect_clean, uint64_t limit) {
  std::vector<uint32_t> pending;
  for (uint32_t line : tier.faulty_lines()) {
    if (tier.correctable(line) && !ecc_unread.count(line)) pending.push_back(line);
  }
  auto scrubbed = [&] {
    return std::all_of(pending.begin(), pending.end(), [&](uint32_t line) { return stored_line_matches(line, true); });
  };
  for (uint64_t waited = 0; waited < limit && !scrubbed(); waited += 16) run(16);
  for (uint32_t line : pending) {
    if (stored_line_matches(line, true)) {
      tier.scrub(line);
    } else if (!stored_line_matches(line, false)) {
      error("tier line " + std::to_string(line) + " holds neither its injected error nor its scrubbed code");
    } else if (expect_clean) {
      error("tier line " + std::to_string(line) + " not scrubbed after its corrected read");
    }
  }
}

uint8_t Env::load_read(uint32_t address, uint32_t beats, std::vector<Line>& data, uint32_t size,
                       uint32_t burst_type) {
  LoadDriver::Burst burst;
  burst.id = random_.below(256);
  burst.address = address;
  burst.beats = beats;
  burst.size = size;
  burst.burst = burst_type;
  load.start(&burst);
  wait_until([&] { return burst.done; }, 200000, "load read data");
  data = burst.data;
  return burst.resp;
}

void Env::load_lines(uint32_t first_line, const std::vector<Line>& lines) {
  size_t done = 0;
  while (done < lines.size()) {
    const uint32_t line = first_line + static_cast<uint32_t>(done);
    const uint32_t room = 64 - (line % 64);
    const size_t count = std::min<size_t>(room, lines.size() - done);
    std::vector<Line> chunk(lines.begin() + static_cast<long>(done), lines.begin() + static_cast<long>(done + count));
    const uint8_t resp = load_write(line * 64, chunk, std::vector<uint64_t>(count, ~0ull));
    if (resp != msm::reg::kOkay) error("load write of tier lines refused");
    done += count;
  }
}

unsigned Env::submit(const msm::JobDesc& job, bool advance) {
  auto record = std::make_unique<JobRecord>();
  record->result = model.run_job(job, memories());
  for (const auto& fault : model.faults) error("test construction: " + fault);
  model.faults.clear();
  msm::JobResult& result = record->result;
  const msm::JobDesc& desc = result.desc;
  for (uint64_t line : result.read_lines) host.readable_lines.insert(line);

  if (desc.memory_mode && !result.aborted && !desc.backward) {
    const uint64_t out_bytes = 64ull * result.total_beats();
    const uint64_t bitmap_bytes = result.bitmap().size();
    if (out_bytes) host.writable.push_back({desc.out_addr, desc.out_addr + out_bytes});
    if (bitmap_bytes) host.writable.push_back({desc.bitmap_addr, desc.bitmap_addr + bitmap_bytes});
    if (host.write_errors.any(desc.out_addr, out_bytes) || host.write_errors.any(desc.bitmap_addr, bitmap_bytes)) {
      record->write_error = true;
      result.err |= msm::kCauseOutResp;
      result.log.push_back(msm::LogEntry{msm::LogSource::kOutput, desc.tag, 0, 0, msm::kCauseOutResp});
    }
  }
  // the job's tier reads come before its tier writes, so they are noted
  // against the lines as they are before the writes
  for (const auto& [line, reads] : result.stats.faulty_reads) note_tier_read(line, reads);
  if (desc.backward) {
    // the model's updates become the expected memory for every later job
    for (const auto& write : result.writes) {
      for (size_t beat = 0; beat < write.data.size(); ++beat) {
        offchip_expected.write(write.address / 64 + beat, write.data[beat].data(), write.strobes[beat], write.resp != 0,
                               offchip);
      }
    }
    for (const auto& write : result.tier_writes) {
      note_tier_access(write.line, tier.write_line(write.line, write.data.data(), write.strobe));
      if (!tier.correctable(write.line)) ecc_unread.erase(write.line);
    }
    record->write_seen.assign(result.writes.size(), false);
    record->write_answered.assign(result.writes.size(), false);
    expected_rows_updated += result.stats.rows_updated;
    expected_rows_skipped += result.stats.rows_skipped;
    for (unsigned port = 0; port < 2; ++port) expected_writes[port] += result.stats.writes[port];
    if (grad_dump_) dump_gradients(result);
  }
  if (pool_dump_ && !desc.backward) record->dump = dump_entries(result);
  if (!desc.memory_mode || desc.backward) {
    for (size_t v = 0; v < result.vectors.size(); ++v) {
      const msm::ExpectedVector& vector = result.vectors[v];
      const DumpEntry* dump = record->dump.empty() ? nullptr : &record->dump[v];
      sink.expect(ExpectedPacket{desc.tag, vector.length, &vector, desc.copy, dump});
    }
  }
  expected_log.insert(expected_log.end(), result.log.begin(), result.log.end());
  expected_errors += result.log.size();
  expected_bags += desc.backward ? result.stats.bags : result.vectors.size();
  expected_rows_on += result.stats.rows_onchip;
  expected_rows_off += result.stats.rows_offchip;

  record->entry = (registers.producer() + staged_jobs) & 63;
  const msm::DescriptorWords words = msm::encode_job(job);
  for (unsigned w = 0; w < 16; ++w) write_checked(msm::reg::kRing + 64 * record->entry + 4 * w, words[w]);
  jobs.push_back(std::move(record));
  ++staged_jobs;
  if (advance) advance_producer();
  return jobs.back()->entry;
}

void Env::advance_producer() {
  const uint32_t next = (registers.producer() + staged_jobs) & 0x7F;
  write_checked(msm::reg::kRingProd, next);
  staged_jobs = 0;
}

void Env::complete_through(uint32_t consumer) {
  char text[200];
  while (registers.consumer() != consumer) {
    if (jobs_done >= jobs.size()) {
      error("RING_CONS advanced past the last submitted job");
      registers.set_consumer(consumer);
      return;
    }
    JobRecord& job = *jobs[jobs_done];
    const msm::JobResult& result = job.result;
    const uint32_t status = read(msm::reg::kJobStatus + 4 * job.entry);
    const uint32_t expected = msm::job_status_value(result.desc.tag, result.err);
    if (status != expected) {
      std::snprintf(text, sizeof text, "job %u (entry %u): JOB_STATUS 0x%08x, expected 0x%08x", result.desc.tag,
                    job.entry, status, expected);
      error(text);
    }
    if (result.desc.backward) {
      size_t unseen = 0;
      size_t unanswered = 0;
      for (size_t w = 0; w < result.writes.size(); ++w) {
        if (!job.write_seen[w]) ++unseen;
        if (!job.write_answered[w]) ++unanswered;
      }
      if (unseen || unanswered) {
        std::snprintf(text, sizeof text,
                      "backward job %u completed with %zu of its %zu writes not made and %zu not answered",
                      result.desc.tag, unseen, result.writes.size(), unanswered);
        error(text);
      }
    }
    if (result.desc.memory_mode && !result.aborted && !result.desc.backward) {
      uint64_t beat = 0;
      for (size_t v = 0, first = 0; v < job.dump.size(); first += result.vectors[v].beats, ++v) {
        std::vector<uint8_t> out(64ull * result.vectors[v].beats);
        host.memory.read(result.desc.out_addr + 64 * first, out.data(), out.size());
        dump_vector(job.dump[v], out.data(), out.size());
      }
      bool described = false;
      for (const auto& vector : result.vectors) {
        for (uint32_t b = 0; b < vector.beats; ++b, ++beat) {
          const uint64_t address = result.desc.out_addr + 64 * beat;
          if (host.write_errors.any(address, 64)) continue;
          uint8_t data[64];
          host.memory.read(address, data, 64);
          if (std::memcmp(data, &vector.data[64ull * b], 64) != 0) {
            std::snprintf(text, sizeof text,
                          "job %u memory vector sample %u position %u (table %u, n %u) beat %u differs at 0x%llx",
                          result.desc.tag, vector.sample, vector.position, vector.table, vector.length, b,
                          static_cast<unsigned long long>(address));
            error(text);
            if (!described) {
              described = true;
              describe_bag(result.desc.copy, vector);
            }
          }
        }
      }
      const std::vector<uint8_t> bitmap = result.bitmap();
      for (size_t line = 0; line < bitmap.size(); line += 64) {
        if (host.write_errors.any(result.desc.bitmap_addr + line, 64)) continue;
        uint8_t data[64];
        host.memory.read(result.desc.bitmap_addr + line, data, 64);
        if (std::memcmp(data, &bitmap[line], 64) != 0) {
          for (int b = 0; b < 64; ++b) {
            if (data[b] != bitmap[line + b]) {
              std::snprintf(text, sizeof text, "job %u poison bitmap byte %llu: 0x%02x, expected 0x%02x",
                            result.desc.tag, static_cast<unsigned long long>(line + b), data[b], bitmap[line + b]);
              error(text);
              break;
            }
          }
        }
      }
    }
    job.completed = true;
    ++jobs_done;
    registers.complete_job();
  }
}

void Env::poll_consumer() {
  const uint32_t consumer = read(msm::reg::kRingCons) & 0x7F;
  complete_through(consumer);
}

bool Env::wait_jobs(uint64_t limit) {
  const uint64_t start = cycle_;
  while (jobs_done < jobs.size()) {
    if (cycle_ - start > limit) {
      char text[160];
      std::snprintf(text, sizeof text, "jobs did not complete: %zu of %zu done, RING_CONS %u", jobs_done,
                    jobs.size(), registers.consumer());
      error(text);
      return false;
    }
    run(64);
    poll_consumer();
  }
  if (sink.pending()) error("stream: vectors still expected after every job completed");
  return true;
}

void Env::drain_error_log() {
  const uint32_t count = read(msm::reg::kErrlogCount);
  if (count > msm::reg::kLogEntries) error("ERRLOG_COUNT above the log depth");
  for (uint32_t i = 0; i < count && i < msm::reg::kLogEntries; ++i) {
    const uint32_t head0 = read(msm::reg::kErrlogHead0);
    const uint32_t head1 = read(msm::reg::kErrlogHead1);
    log_seen.push_back(msm::decode_log(head0, head1));
    write(msm::reg::kErrlogPop, 1);
  }
}

void Env::check_error_log() {
  char text[200];
  drain_error_log();
  const uint32_t overflow = read(msm::reg::kErrlogOverflow);
  const uint64_t total = expected_log.size();
  if (log_seen.size() + overflow != total) {
    std::snprintf(text, sizeof text, "error log: %zu entries read and %u dropped, expected %llu in all",
                  log_seen.size(), overflow, static_cast<unsigned long long>(total));
    error(text);
  }
  // bag entries in output order, the rest matched as a set
  std::vector<msm::LogEntry> remaining = expected_log;
  size_t bag_cursor = 0;
  for (const auto& entry : log_seen) {
    auto match = std::find_if(remaining.begin(), remaining.end(),
                              [&](const msm::LogEntry& expected) { return expected.accepts(entry); });
    if (match == remaining.end()) {
      std::snprintf(text, sizeof text, "error log entry tag %u sample %u table %u cause 0x%02x not expected",
                    entry.tag, entry.sample, entry.table, entry.cause);
      error(text);
      continue;
    }
    if (match->source == msm::LogSource::kBag) {
      size_t position = 0;
      for (auto it = expected_log.begin(); it != expected_log.end(); ++it) {
        if (it->source == msm::LogSource::kBag) {
          if (it->accepts(entry)) break;
          ++position;
        }
      }
      if (position < bag_cursor) error("error log: poisoned-bag entries out of output order");
      bag_cursor = position;
    }
    remaining.erase(match);
  }
  if (overflow == 0 && !remaining.empty()) {
    const auto& entry = remaining.front();
    std::snprintf(text, sizeof text, "error log misses %zu entries, first: tag %u sample %u table %u cause 0x%02x",
                  remaining.size(), entry.tag, entry.sample, entry.table, entry.cause);
    error(text);
  }
  if (read(msm::reg::kErrlogCount) != 0) error("error log not empty after popping every entry");
  expected_log.clear();
  log_seen.clear();
}

void Env::check_counters() {
  char text[200];
  auto expect = [&](uint32_t address, uint64_t value, const char* name) {
    const uint32_t seen = read(address);
    if (seen != static_cast<uint32_t>(value)) {
      std::snprintf(text, sizeof text, "counter %s = %u, expected %llu", name, seen,
                    static_cast<unsigned long long>(value));
      error(text);
    }
  };
  expect(msm::reg::kBags, expected_bags, "BAGS");
  expect(msm::reg::kTbl0Beats, table0.beats, "TBL0_BEATS");
  expect(msm::reg::kTbl1Beats, table1.beats, "TBL1_BEATS");
  expect(msm::reg::kErrors, expected_errors, "ERRORS");
  expect(msm::reg::kOutStall, sink.stall_cycles, "OUT_STALL");
  const uint64_t before = since_reset();
  const uint32_t cycles = read(msm::reg::kCycles);
  if (cycles < before || cycles > since_reset()) {
    std::snprintf(text, sizeof text, "CYCLES %u outside %llu..%llu", cycles, static_cast<unsigned long long>(before),
                  static_cast<unsigned long long>(since_reset()));
    error(text);
  }
  // every off-chip row either issues a read or joins one in flight
  expect(msm::reg::kOnRows, expected_rows_on, "ON_ROWS");
  expect(msm::reg::kOffRows, expected_rows_off, "OFF_ROWS");
  expect(msm::reg::kMerges, expected_rows_off - table0.bursts - table1.bursts, "MERGES");
  expect(msm::reg::kRowsUpdated, expected_rows_updated, "ROWS_UPDATED");
  expect(msm::reg::kRowsSkipped, expected_rows_skipped, "ROWS_SKIPPED");
  expect(msm::reg::kTbl0Writes, table0.write_bursts, "TBL0_WRITES");
  expect(msm::reg::kTbl1Writes, table1.write_bursts, "TBL1_WRITES");
  // write bursts per port as the model placed them
  for (unsigned port = 0; port < 2; ++port) {
    const uint64_t seen = port ? table1.write_bursts : table0.write_bursts;
    if (seen != expected_writes[port]) {
      std::snprintf(text, sizeof text, "table port %u took %llu write bursts, expected %llu", port,
                    static_cast<unsigned long long>(seen), static_cast<unsigned long long>(expected_writes[port]));
      error(text);
    }
  }

  // a line read again before its scrub lands counts again, so ECC_CORR has a range
  expect(msm::reg::kEccUncorr, expected_ecc_uncorr, "ECC_UNCORR");
  const uint32_t corrected = read(msm::reg::kEccCorr);
  if (corrected < ecc_corr_min || corrected > ecc_corr_max) {
    std::snprintf(text, sizeof text, "counter ECC_CORR = %u, expected %llu to %llu", corrected,
                  static_cast<unsigned long long>(ecc_corr_min), static_cast<unsigned long long>(ecc_corr_max));
    error(text);
  }
  ecc_corr_min = ecc_corr_max = corrected;
  const uint32_t address = read(msm::reg::kEccAddr);
  const bool allowed = ecc_addr_candidates.count(address) || (!ecc_addr_certain && address == ecc_addr);
  if (!allowed) {
    std::string lines;
    for (uint32_t line : ecc_addr_candidates) lines += " " + std::to_string(line);
    if (!ecc_addr_certain) lines += " " + std::to_string(ecc_addr);
    error("ECC_ADDR = " + std::to_string(address) + ", expected one of" + lines);
  }
  ecc_addr = address;
  ecc_addr_candidates.clear();
  ecc_addr_certain = false;
}

void Env::describe_bag(unsigned copy, const msm::ExpectedVector& vector) {
  const msm::MapEntry& entry = model.map(copy, vector.table);
  std::printf("  bag of table %u (copy %u, D %u, %u ranges, exp_offset %d):", vector.table, copy, entry.dim, entry.count,
              entry.exp_offset);
  for (uint32_t index : vector.indices) {
    const msm::RowLookup row = model.lookup(entry, index);
    std::printf(" %u:%s%llx%s", index, row.tier == msm::Tier::kOnChip ? "on@" : "off@",
                static_cast<unsigned long long>(row.line), row.address_error ? "!" : "");
  }
  std::printf("\n  ranges:");
  for (uint32_t r = 0; r < entry.count; ++r) {
    std::printf(" [..%u %s base 0x%llx stride %u fmt %u]", entry.ranges[r].last_row,
                entry.ranges[r].tier == msm::Tier::kOnChip ? "on" : "off",
                static_cast<unsigned long long>(entry.ranges[r].base), entry.ranges[r].stride,
                static_cast<unsigned>(entry.ranges[r].format));
  }
  std::printf("\n");
}

std::vector<DumpEntry> Env::dump_entries(const msm::JobResult& result) {
  std::vector<DumpEntry> entries;
  const msm::JobDesc& desc = result.desc;
  for (const auto& vector : result.vectors) {
    const msm::TableDesc& table = result.table_list[vector.position];
    const msm::MapEntry& map = model.map(desc.copy, vector.table);
    DumpEntry entry;
    entry.header.tag = static_cast<uint16_t>(desc.tag);
    entry.header.pool = static_cast<uint8_t>(table.mode);
    entry.header.ofmt = desc.bf16_out ? 1 : 0;
    entry.header.sample = vector.sample;
    entry.header.table = static_cast<uint16_t>(vector.table);
    entry.header.position = static_cast<uint16_t>(vector.position);
    entry.header.dim = static_cast<uint16_t>(map.dim);
    entry.header.n = static_cast<uint16_t>(vector.length);
    entry.header.poison = vector.poison;
    entry.header.exp_offset = static_cast<int8_t>(map.exp_offset);
    if (!vector.poison) {
      const uint32_t begin = host.memory.read32((table.offsets + 4ull * vector.sample) & msm::kAddressMask);
      for (size_t i = 0; i < vector.indices.size(); ++i) {
        const msm::RowLookup lookup = model.lookup(map, vector.indices[i]);
        PoolDump::Row row;
        row.fmt = static_cast<uint8_t>(lookup.format);
        row.tier = lookup.tier == msm::Tier::kOnChip ? 1 : 0;
        row.index = vector.indices[i];
        if (table.mode == msm::PoolMode::kWeightedSum) {
          row.weight = host.memory.read32((table.weights + 4ull * (begin + i)) & msm::kAddressMask);
        }
        row.bytes.resize(64ull * lookup.lines);
        for (uint32_t l = 0; l < lookup.lines; ++l) {
          if (lookup.tier == msm::Tier::kOnChip) {
            std::memcpy(&row.bytes[64ull * l], tier.line(static_cast<uint32_t>(lookup.line) + l), 64);
          } else {
            offchip.read((lookup.line + l) * 64, &row.bytes[64ull * l], 64);
          }
        }
        entry.rows.push_back(std::move(row));
      }
    }
    entries.push_back(std::move(entry));
  }
  return entries;
}

void Env::dump_vector(const DumpEntry& entry, const uint8_t* out, size_t bytes) {
  if (!pool_dump_) return;
  if (!pool_dump_->add_vector(entry.header, entry.rows, out, bytes)) error("pool dump: " + pool_dump_->error());
}

void Env::dump_gradients(const msm::JobResult& result) {
  for (const auto& record : result.gradients) {
    GradDump::Record header;
    header.tag = static_cast<uint16_t>(result.desc.tag);
    header.gfmt = record.bf16 ? 1 : 0;
    header.factors = record.factors;
    header.unique = record.unique;
    header.row = record.row;
    header.table = static_cast<uint16_t>(record.table);
    header.position = static_cast<uint16_t>(record.position);
    header.dim = static_cast<uint16_t>(record.dim);
    if (!grad_dump_->add(header, record.refs, record.weights, record.bytes, record.g)) {
      error("gradient dump: " + grad_dump_->error());
    }
  }
}

void Env::note_table_write(unsigned port, const TableWrite& write) {
  char text[240];
  // jobs complete in order and a backward job's writes all come before the
  // next job starts, so a write belongs to the oldest job with writes to make
  auto matches = [&](const msm::ExpectedWrite& expected) {
    return expected.address == write.address && expected.strobes == write.strobes;
  };
  JobRecord* owner = nullptr;
  size_t index = 0;
  bool first = true;
  for (size_t k = jobs_done; k < jobs.size() && !owner; ++k) {
    JobRecord& record = *jobs[k];
    if (record.writes_seen == record.result.writes.size()) continue;
    for (size_t w = 0; w < record.result.writes.size(); ++w) {
      if (!record.write_seen[w] && matches(record.result.writes[w])) {
        owner = &record;
        index = w;
        break;
      }
    }
    if (!owner) first = false;
  }
  if (!owner) {
    std::snprintf(text, sizeof text, "tbl%u: write of %u beats at 0x%llx (strobes 0x%016llx) matches no update", port,
                  write.beats, static_cast<unsigned long long>(write.address),
                  static_cast<unsigned long long>(write.strobes.empty() ? 0 : write.strobes.back()));
    error(text);
    // the line's present contents stay the expected ones
    for (uint32_t b = 0; b < write.beats; ++b) offchip_expected.write(write.address / 64 + b, nullptr, 0, false, offchip);
    return;
  }
  const msm::ExpectedWrite& expected = owner->result.writes[index];
  if (!first) {
    std::snprintf(text, sizeof text, "tbl%u: write at 0x%llx of job %u before an earlier job's writes were all made",
                  port, static_cast<unsigned long long>(write.address), owner->result.desc.tag);
    error(text);
  }
  if (expected.port != port) {
    std::snprintf(text, sizeof text, "tbl%u: write at 0x%llx on the port other than its read's", port,
                  static_cast<unsigned long long>(write.address));
    error(text);
  }
  for (uint32_t b = 0; b < write.beats; ++b) {
    for (unsigned byte = 0; byte < 64; ++byte) {
      if (((write.strobes[b] >> byte) & 1) && write.data[b][byte] != expected.data[b][byte]) {
        std::snprintf(text, sizeof text,
                      "tbl%u: %s write of job %u table %u unique row %u at 0x%llx beat %u byte %u: 0x%02x, expected "
                      "0x%02x",
                      port, expected.state ? "state" : "row", owner->result.desc.tag, expected.table, expected.unique,
                      static_cast<unsigned long long>(write.address), b, byte, write.data[b][byte],
                      expected.data[b][byte]);
        error(text);
        byte = 64;
        b = write.beats;
      }
    }
  }
  if (write.resp != expected.resp) error("test construction: write response differs from the model's");
  owner->write_seen[index] = true;
  ++owner->writes_seen;
  write_owner_[{port, write.id}] = {owner, index};
}

void Env::note_write_response(unsigned port, uint32_t id) {
  auto found = write_owner_.find({port, id});
  if (found == write_owner_.end()) return;
  found->second.first->write_answered[found->second.second] = true;
  write_owner_.erase(found);
}

void Env::check_offchip() {
  char text[200];
  uint32_t reported = 0;
  std::vector<uint64_t> lines;
  for (const auto& [line, entry] : offchip_expected.lines()) lines.push_back(line);
  std::sort(lines.begin(), lines.end());
  for (uint64_t line : lines) {
    const msm::LineOverlay::Entry& entry = *offchip_expected.find(line);
    uint8_t data[64];
    offchip.read(line * 64, data, 64);
    for (unsigned b = 0; b < 64; ++b) {
      if (((entry.known >> b) & 1) && data[b] != entry.data[b]) {
        if (reported++ < 8) {
          std::snprintf(text, sizeof text, "off-chip line 0x%llx byte %u: 0x%02x, expected 0x%02x",
                        static_cast<unsigned long long>(line), b, data[b], entry.data[b]);
          error(text);
        }
        break;
      }
    }
  }
  if (reported > 8) error(std::to_string(reported) + " off-chip lines differ in all");
  reporter.note("off-chip lines compared: " + std::to_string(lines.size()));
}

void Env::check_tier(uint32_t first_line, uint32_t lines) {
  uint32_t line = first_line;
  while (line < first_line + lines) {
    const uint32_t beats = std::min<uint32_t>(64 - line % 64, first_line + lines - line);
    read_back(line, beats);
    line += beats;
  }
}

void Env::restore_offchip_line(uint64_t line, const uint8_t* data) {
  offchip.write(line * 64, data, 64);
  offchip_expected.restore(line, data);
}

void Env::close_dump() {
  if (grad_dump_) {
    const uint32_t records = grad_dump_->count();
    if (!grad_dump_->close()) error("gradient dump: " + grad_dump_->error());
    std::printf("  gradient dump: %u records\n", records);
    grad_dump_.reset();
  }
  if (!pool_dump_) return;
  const uint32_t count = pool_dump_->count();
  if (!pool_dump_->close()) error("pool dump: " + pool_dump_->error());
  std::printf("  pool dump: %u vectors\n", count);
  pool_dump_.reset();
}

void Env::check_idle() {
  // idle also waits for the landing buffer to free its slots, in issue order
  const uint64_t start = now();
  // idle also means no table-port write without its response
  auto writes_settled = [&] {
    if (table0.writes_outstanding() || table1.writes_outstanding()) {
      error("STATUS.idle with table-port writes outstanding (" + std::to_string(table0.writes_outstanding()) + " and " +
            std::to_string(table1.writes_outstanding()) + ")");
    }
  };
  uint32_t status = read(msm::reg::kStatus);
  if (status & msm::reg::kStatusIdle) {
    writes_settled();
    return;
  }

  std::string profile;
  uint32_t occupancy = read(msm::reg::kLandOcc);
  uint64_t sampled = now();
  while (!(status & msm::reg::kStatusIdle) && now() - start < kIdleWait) {
    status = read(msm::reg::kStatus);
    const uint32_t next = read(msm::reg::kLandOcc);
    profile += " " + std::to_string((next - occupancy) / std::max<uint64_t>(1, now() - sampled));
    occupancy = next;
    sampled = now();
  }
  if (!(status & msm::reg::kStatusIdle)) {
    error("STATUS.idle is 0 " + std::to_string(kIdleWait) + " cycles after every job completed (outstanding: host " +
          std::to_string(host.outstanding()) + ", table ports " + std::to_string(table0.outstanding()) + " and " +
           std::to_string(table1.outstanding()) + " (writes " + std::to_string(table0.writes_outstanding()) + " and " +
          std::to_string(table1.writes_outstanding()) + "), stream vectors " + std::to_string(sink.pending()) +
          "); landing lines in use meanwhile:" + profile);
  } else {
    writes_settled();
    reporter.note("STATUS.idle rose " + std::to_string(now() - start) + " cycles after the last completion");
  }
}

}  // namespace tb
