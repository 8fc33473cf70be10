#include "msm_regs_model.h"

namespace msm {

namespace {

bool in_block(uint32_t address, uint32_t base, uint32_t words) { return address >= base && address < base + 4 * words; }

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
  return access(address) != Access::kUnmapped;
}

RegisterModel::Access RegisterModel::access(uint32_t address) {
  address &= 0xFFFC;
  if (in_block(address, reg::kMapStage, reg::kStageWords)) return Access::kReadWrite;
  if (in_block(address, reg::kRing, 16 * reg::kRingEntries)) return Access::kReadWrite;
  if (in_block(address, reg::kJobStatus, reg::kRingEntries)) return Access::kReadOnly;
  if (address >= reg::kCycles && address <= reg::kErrors) return Access::kReadOnly;
  if (address >= reg::kRowsUpdated && address <= reg::kTbl1Writes) return Access::kReadOnly;
  switch (address) {
    case reg::kId:
    case reg::kStatus:
    case reg::kRingCons:
    case reg::kErrlogCount:
    case reg::kErrlogOverflow:
    case reg::kErrlogHead0:
    case reg::kErrlogHead1:
    case reg::kEccAddr:
    case reg::kLandOcc:
      return Access::kReadOnly;
    case reg::kCtrl:
    case reg::kRingProd:
    case reg::kMergeWindow:
    case reg::kSchedMargin:
    case reg::kMapMeta:
    case reg::kMapCmd:
    case reg::kIrqEnable:
    case reg::kLandPeak:
      return Access::kReadWrite;
    case reg::kIrqStatus:
      return Access::kWriteOneClear;
    case reg::kErrlogPop:
      return Access::kWriteOnly;
    default:
      return Access::kUnmapped;
  }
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
  const Access kind = access(address);
  // every refusal leaves the state as it was
  if (kind == Access::kUnmapped || kind == Access::kReadOnly) return reg::kSlvErr;
  if ((strobe & 0xF) != 0xF) return reg::kSlvErr;
  if (in_block(address, reg::kRing, 16 * reg::kRingEntries)) {
    const unsigned entry = (address - reg::kRing) / 64;
    const unsigned word = ((address - reg::kRing) % 64) / 4;
    if (owned(entry)) return reg::kSlvErr;
    ring_[entry][word] = data;
    ring_known_[entry][word] = true;
    return reg::kOkay;
  }
  if (in_block(address, reg::kMapStage, reg::kStageWords)) {
    const unsigned word = (address - reg::kMapStage) / 4;
    stage_[word] = data;
    stage_known_[word] = true;
    return reg::kOkay;
  }
  switch (address) {
    case reg::kCtrl:
      ctrl_ = data & 7;
      return reg::kOkay;
    case reg::kRingProd: {
      const uint32_t next = data & 0x7F;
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
      merge_window_ = data & 0x7FF;
      return reg::kOkay;
    case reg::kSchedMargin:
      sched_margin_ = data & 0x7FF;
      return reg::kOkay;
    case reg::kMapMeta:
      map_meta_ = data & 0x7FFFF;
      return reg::kOkay;
    case reg::kMapCmd: {
      const uint32_t command = data & 0x3FF;
      const unsigned table = command & 0xFF;
      const unsigned copy = (command >> 8) & 1;
      if (command & reg::kMapCmdWrite) {
        const MapEntry staged = decode_map(map_meta_, stage_);
        if (staged.dim > 256 || staged.count > 16 || copy_in_use(copy)) return reg::kSlvErr;
        for (unsigned r = 0; r < staged.count; ++r) {
          if (static_cast<unsigned>(staged.ranges[r].format) > static_cast<unsigned>(RowFormat::kE5m2)) {
            return reg::kSlvErr;
          }
        }
        map_cmd_ = command;
        committed_[copy][table] = true;
        words_[copy][table] = stage_;
        model_.set_map(copy, table, staged);
      } else {
        map_cmd_ = command;
        map_meta_ = encode_map_meta(model_.map(copy, table));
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
      irq_enable_ = data & 3;
      return reg::kOkay;
    case reg::kLandPeak:
      // the value taken is the occupancy in that cycle, not the data
      return reg::kOkay;
    default:
      // IRQ_STATUS and ERRLOG_POP act on state the testbench checks itself
      return reg::kOkay;
  }
}

uint8_t RegisterModel::read(uint32_t address, std::optional<uint32_t>& data) const {
  address &= 0xFFFC;
  data.reset();
  const Access kind = access(address);
  if (kind == Access::kUnmapped || kind == Access::kWriteOnly) {
    data = 0;
    return reg::kSlvErr;
  }
  if (in_block(address, reg::kRing, 16 * reg::kRingEntries)) {
    const unsigned entry = (address - reg::kRing) / 64;
    const unsigned word = ((address - reg::kRing) % 64) / 4;
    if (ring_known_[entry][word]) data = ring_[entry][word];
    return reg::kOkay;
  }
  if (in_block(address, reg::kMapStage, reg::kStageWords)) {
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
    default:
      break;
  }
  return reg::kOkay;
}

}  // namespace msm
