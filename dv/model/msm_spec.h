#pragma once

#include <array>
#include <cstdint>

#include "msm_model.h"

namespace msm {
namespace reg {

constexpr uint32_t kId = 0x0000;
constexpr uint32_t kCtrl = 0x0004;
constexpr uint32_t kStatus = 0x0008;
constexpr uint32_t kRingProd = 0x000C;
constexpr uint32_t kRingCons = 0x0010;
constexpr uint32_t kMergeWindow = 0x0014;
constexpr uint32_t kSchedMargin = 0x0018;
constexpr uint32_t kMapMeta = 0x0020;
constexpr uint32_t kMapCmd = 0x0024;
constexpr uint32_t kMapStage = 0x0100;
constexpr uint32_t kJobStatus = 0x0200;
constexpr uint32_t kIrqStatus = 0x0400;
constexpr uint32_t kIrqEnable = 0x0404;
constexpr uint32_t kErrlogCount = 0x0410;
constexpr uint32_t kErrlogOverflow = 0x0414;
constexpr uint32_t kErrlogHead0 = 0x0418;
constexpr uint32_t kErrlogHead1 = 0x041C;
constexpr uint32_t kErrlogPop = 0x0420;
constexpr uint32_t kEccAddr = 0x0424;
constexpr uint32_t kRing = 0x1000;

constexpr uint32_t kCycles = 0x0440;
constexpr uint32_t kOnBusy = 0x0444;
constexpr uint32_t kOnStall = 0x0448;
constexpr uint32_t kOffBusy = 0x044C;
constexpr uint32_t kOffStall = 0x0450;
constexpr uint32_t kOffWait = 0x0454;
constexpr uint32_t kOnRows = 0x0458;
constexpr uint32_t kOffRows = 0x045C;
constexpr uint32_t kBags = 0x0460;
constexpr uint32_t kMerges = 0x0464;
constexpr uint32_t kEccCorr = 0x0468;
constexpr uint32_t kEccUncorr = 0x046C;
constexpr uint32_t kTbl0Beats = 0x0470;
constexpr uint32_t kTbl1Beats = 0x0474;
constexpr uint32_t kOutStall = 0x0478;
constexpr uint32_t kErrors = 0x047C;
constexpr uint32_t kLandOcc = 0x0480;
constexpr uint32_t kLandPeak = 0x0484;
constexpr uint32_t kLandPeakMask = 0x7FF;
constexpr uint32_t kRowsUpdated = 0x0488;
constexpr uint32_t kRowsSkipped = 0x048C;
constexpr uint32_t kTbl0Writes = 0x0490;
constexpr uint32_t kTbl1Writes = 0x0494;

constexpr uint32_t kIdValue = 0x4D534D03;
constexpr uint32_t kCtrlEnable = 1u << 0;
constexpr uint32_t kCtrlStop = 1u << 1;
constexpr uint32_t kCtrlFullCredit = 1u << 2;
constexpr uint32_t kStatusIdle = 1u << 0;
constexpr uint32_t kStatusHalted = 1u << 1;
constexpr uint32_t kMapCmdWrite = 1u << 9;
constexpr uint32_t kMapCmdBusy = 1u << 31;
constexpr uint32_t kIrqJobDone = 1u << 0;
constexpr uint32_t kIrqError = 1u << 1;
constexpr unsigned kStageWords = 48;
constexpr unsigned kRingEntries = 64;
constexpr unsigned kLogEntries = 32;

constexpr uint8_t kOkay = 0;
constexpr uint8_t kSlvErr = 2;
constexpr uint8_t kDecErr = 3;

}  // namespace reg

using DescriptorWords = std::array<uint32_t, 16>;

DescriptorWords encode_job(const JobDesc& job);
JobDesc decode_job(const DescriptorWords& words);
void encode_table(const TableDesc& table, uint8_t* raw);
TableDesc decode_table(const uint8_t* raw);
void encode_backward_table(const BackwardTableDesc& table, uint8_t* raw);
BackwardTableDesc decode_backward_table(const uint8_t* raw);

uint32_t encode_map_meta(const MapEntry& entry);
std::array<uint32_t, reg::kStageWords> encode_map_word(const MapEntry& entry);
MapEntry decode_map(uint32_t meta, const std::array<uint32_t, reg::kStageWords>& words);

LogEntry decode_log(uint32_t head0, uint32_t head1);
uint32_t tuser_value(uint32_t tag, bool poison);
uint32_t job_status_value(uint32_t tag, uint32_t err);
unsigned table_port(uint64_t line);

}  // namespace msm
