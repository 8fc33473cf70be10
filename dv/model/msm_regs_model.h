#pragma once

#include <array>
#include <cstdint>
#include <optional>

#include "msm_model.h"
#include "msm_spec.h"

namespace msm {

// register file and job ring as software sees them; counters, status and the
// error log are checked by the testbench against the job results instead
class RegisterModel {
 public:
  explicit RegisterModel(ReferenceModel& model, uint32_t merge_window_reset = 192)
      : model_(model), merge_window_reset_(merge_window_reset) {
    reset();
  }

  void reset();
  // predicted response of a write; an accepted write updates the state, a
  // refused one (any strobe low, read-only or unmapped) changes nothing
  uint8_t write(uint32_t address, uint32_t data, uint8_t strobe);
  // predicted response and data of a read of a register the model holds;
  // nullopt data where the value depends on traffic
  uint8_t read(uint32_t address, std::optional<uint32_t>& data) const;

  void complete_job() { cons_ = (cons_ + 1) & 0x7F; }
  void set_consumer(uint32_t cons) { cons_ = cons & 0x7F; }
  uint32_t producer() const { return prod_; }
  uint32_t consumer() const { return cons_; }
  uint32_t pending() const { return (prod_ - cons_) & 0x7F; }
  bool owned(unsigned entry) const;
  bool copy_in_use(unsigned copy) const;
  const DescriptorWords& ring(unsigned entry) const { return ring_[entry]; }
  enum class Access : uint8_t { kUnmapped, kReadOnly, kReadWrite, kWriteOnly, kWriteOneClear };
  static Access access(uint32_t address);
  static bool mapped(uint32_t address);

 private:
  ReferenceModel& model_;
  uint32_t merge_window_reset_;
  uint32_t ctrl_ = 0;
  uint32_t prod_ = 0;
  uint32_t cons_ = 0;
  uint32_t merge_window_ = 0;
  uint32_t sched_margin_ = 0;
  uint32_t map_meta_ = 0;
  uint32_t map_cmd_ = 0;
  uint32_t irq_enable_ = 0;
  std::array<uint32_t, reg::kStageWords> stage_{};
  std::array<bool, reg::kStageWords> stage_known_{};
  std::array<DescriptorWords, reg::kRingEntries> ring_{};
  std::array<std::array<bool, 16>, reg::kRingEntries> ring_known_{};
  std::array<unsigned, reg::kRingEntries> owned_copy_{};
  std::array<std::array<bool, kTables>, 2> committed_{};
  std::array<std::array<std::array<uint32_t, reg::kStageWords>, kTables>, 2> words_{};
};

}  // namespace msm
