#include "msm_regs_model.h"

namespace msm {

namespace {

uint32_t merge(uint32_t old_value, uint32_t data, uint8_t strobe) {
  uint32_t mask = 0;
  for (int b = 0; b < 4; ++b) {
    if ((strobe >> b) & 1) mask |= 0xFFu << (8 * b);
  }
  return (old_value & ~mask) | (data & mask);
}

}  // namespace

void RegisterModel::reset() {
  ctrl_ = 0;
  prod_ = 0;
  cons_ = 0;
  merge_window_ = merge_window_reset_;
  sched_margin_ = 64;
  map_meta_ = 0;
  map_cmd_ = 0;
  irq_enable_ = 0;
  stage_known_.fill(false);
  for (auto& entry : ring_known_) entry.fill(false);
  for (auto& copy : committed_) copy.fill(false);
  model_.reset_map();
}

bool RegisterModel::mapped(uint32_t address) {
  address &= 0xFFFC;
  if (address <= reg::kSchedMargin) return true;
  if (address == reg::kMapMeta || address == reg::kMapCmd) return true;
  if (address >= reg::kMapStage && address < reg::kMapStage + 4 * reg::kStageWords) return true;
  if (address >= reg::kJobStatus && address < reg::kJobStatus + 4 * reg::kRingEntries) return true;
  if (address == reg::kIrqStatus || address == reg::kIrqEnable) return true;
  if (address >= reg::kErrlogCount && address <= reg::kEccAddr) return true;
  if (address >= reg::kCycles && address <= reg::kErrors) return true;
  if (address >= reg::kRing && address < reg::kRing + 64 * reg::kRingEntries) return true;
  return false;
}

bool RegisterModel::owned(unsigned entry) const {
  const uint32_t distance = (entry - cons_) & 63;
  return distance < pending() && pending() > 0;
}

bool RegisterModel::copy_in_use(unsigned copy) const {
  for (uint32_t k = 0; k < pending(); ++k) {
    if (owned_copy_[(cons_ + k) & 63] == copy) return true;
  }
  return false;
}

uint8_t RegisterModel::write(uint32_t address, uint32_t data, uint8_t strobe) {
  address &= 0xFFFC;
  if (!mapped(address)) return reg::kSlvErr;
  if (address >= reg::kRing) {
    const unsigned entry = (address - reg::kRing) / 64;
    const unsigned word = ((address - reg::kRing) % 64) / 4;
    if (owned(entry)) return reg::kSlvErr;
    ring_[entry][word] = merge(ring_[entry][word], data, strobe);
    if (strobe == 0xF) ring_known_[entry][word] = true;
    return reg::kOkay;
  }
  if (address >= reg::kMapStage && address < reg::kMapStage + 4 * reg::kStageWords) {
    const unsigned word = (address - reg::kMapStage) / 4;
    stage_[word] = merge(stage_[word], data, strobe);
    if (strobe == 0xF) stage_known_[word] = true;
    return reg::kOkay;
  }
  switch (address) {
    case reg::kCtrl:
      ctrl_ = merge(ctrl_, data, strobe) & 7;
      return reg::kOkay;
    case reg::kRingProd: {
      const uint32_t next = merge(prod_, data, strobe) & 0x7F;
      const uint32_t grow = (next - cons_) & 0x7F;
      if (grow > 64 || grow < pending()) return reg::kSlvErr;
      for (uint32_t k = pending(); k < grow; ++k) {
        const unsigned entry = (cons_ + k) & 63;
        owned_copy_[entry] = (ring_[entry][0] >> 16) & 1;
      }
      prod_ = next;
      return reg::kOkay;
    }
    case reg::kMergeWindow:
      merge_window_ = merge(merge_window_, data, strobe) & 0x7FF;
      return reg::kOkay;
    case reg::kSchedMargin:
      sched_margin_ = merge(sched_margin_, data, strobe) & 0x7FF;
      return reg::kOkay;
    case reg::kMapMeta:
      map_meta_ = merge(map_meta_, data, strobe) & 0x3FFF;
      return reg::kOkay;
    case reg::kMapCmd: {
      if (strobe == 0) return reg::kOkay;
      const uint32_t command = merge(map_cmd_, data, strobe) & 0x3FF;
      const unsigned table = command & 0xFF;
      const unsigned copy = (command >> 8) & 1;
      if (command & reg::kMapCmdWrite) {
        const MapEntry staged = decode_map(map_meta_, stage_);
        const uint32_t dim = staged.dim;
        const uint32_t count = staged.count;
        if (dim > 256 || count > 16 || copy_in_use(copy)) return reg::kSlvErr;
        map_cmd_ = command;
        committed_[copy][table] = true;
        words_[copy][table] = stage_;
        model_.set_map(copy, table, decode_map(map_meta_, stage_));
      } else {
        map_cmd_ = command;
        const MapEntry& entry = model_.map(copy, table);
        map_meta_ = encode_map_meta(entry);
        if (committed_[copy][table]) {
          stage_ = words_[copy][table];
          stage_known_.fill(true);
        } else {
          stage_known_.fill(false);
        }
      }
      return reg::kOkay;
    }
    case reg::kIrqEnable:
      irq_enable_ = merge(irq_enable_, data, strobe) & 3;
      return reg::kOkay;
    default:
      return reg::kOkay;
  }
}

uint8_t RegisterModel::read(uint32_t address, std::optional<uint32_t>& data) const {
  address &= 0xFFFC;
  data.reset();
  if (!mapped(address)) {
    data = 0;
    return reg::kSlvErr;
  }
  if (address >= reg::kRing) {
    const unsigned entry = (address - reg::kRing) / 64;
    const unsigned word = ((address - reg::kRing) % 64) / 4;
    if (ring_known_[entry][word]) data = ring_[entry][word];
    return reg::kOkay;
  }
  if (address >= reg::kMapStage && address < reg::kMapStage + 4 * reg::kStageWords) {
    const unsigned word = (address - reg::kMapStage) / 4;
    if (stage_known_[word]) data = stage_[word];
    return reg::kOkay;
  }
  switch (address) {
    case reg::kId:
      data = reg::kIdValue;
      break;
    case reg::kCtrl:
      data = ctrl_;
      break;
    case reg::kRingProd:
      data = prod_;
      break;
    case reg::kMergeWindow:
      data = merge_window_;
      break;
    case reg::kSchedMargin:
      data = sched_margin_;
      break;
    case reg::kMapMeta:
      data = map_meta_;
      break;
    case reg::kMapCmd:
      data = map_cmd_;
      break;
    case reg::kIrqEnable:
      data = irq_enable_;
      break;
    case reg::kErrlogPop:
      data = 0;
      break;
    default:
      break;
  }
  return reg::kOkay;
}

}  // namespace msm
