// Register offsets used by the testbench
#pragma once

#include <cstdint>

// Map the header's C11 static assertions for C++, which spells them static_assert
#if defined(__cplusplus) && !defined(_Static_assert)
#define _Static_assert static_assert
#endif
#include "olt_regs.h"

namespace regmap {

// Global
constexpr uint32_t kId = 0x000;
constexpr uint32_t kCtrl = 0x004;
constexpr uint32_t kSoftReset = 0x008;
constexpr uint32_t kIrqStatus = 0x00C;
constexpr uint32_t kIrqEnable = 0x010;
constexpr uint32_t kIdValue = 0x4F4C5401;

// Time base
constexpr uint32_t kCountLo = 0x100;
constexpr uint32_t kCountHi = 0x104;
constexpr uint32_t kSlipCount = 0x108;
constexpr uint32_t kEpochStartLo = 0x110;
constexpr uint32_t kEpochStartHi = 0x114;
constexpr uint32_t kEpochPeriod = 0x118;
constexpr uint32_t kEpochCtrl = 0x11C;

// PPS and time mark
constexpr uint32_t kPpsStartLo = 0x120;
constexpr uint32_t kPpsStartHi = 0x124;
constexpr uint32_t kPpsPeriod = 0x128;
constexpr uint32_t kPpsWidth = 0x12C;
constexpr uint32_t kPpsCtrl = 0x130;
constexpr uint32_t kTmStatus = 0x134;
constexpr uint32_t kTmCountLo = 0x138;
constexpr uint32_t kTmCountHi = 0x13C;

// Rings, dump at 0x200 and measurement at 0x240
constexpr uint32_t kDumpRing = 0x200;
constexpr uint32_t kMeasRing = 0x240;
constexpr uint32_t kRingBaseLo = 0x00;
constexpr uint32_t kRingBaseHi = 0x04;
constexpr uint32_t kRingSize = 0x08;
constexpr uint32_t kRingWrIdx = 0x0C;
constexpr uint32_t kRingRdIdx = 0x10;
constexpr uint32_t kRingCtrl = 0x14;
constexpr uint32_t kRingIrqTimeout = 0x18;
constexpr uint32_t kRingStatus = 0x1C;
constexpr uint32_t kRingDropCount = 0x20;

// Acquisition
constexpr uint32_t kAcqCmd = 0x500;
constexpr uint32_t kAcqCfg = 0x504;
constexpr uint32_t kPrewipeRate = 0x51C;
constexpr uint32_t kResampleRate = 0x520;
constexpr uint32_t kAcqStatus = 0x570;
constexpr uint32_t kNoiseFloor = 0x574;
constexpr uint32_t kCaptureCountLo = 0x578;
constexpr uint32_t kCaptureCountHi = 0x57C;
constexpr uint32_t kCaptureFrac = 0x580;
constexpr uint32_t kPeakBase = 0x590;

// Channel control
constexpr uint32_t kChActive = 0x600;
constexpr uint32_t kChPool = 0x610;
constexpr uint32_t kChLate = 0x620;
constexpr uint32_t kLatencyMax = 0x630;
constexpr uint32_t kChRefused = 0x640;
constexpr uint32_t kLoopDropCount = 0x700;

// Descriptors
constexpr uint32_t kDescBase = 0x1000;
constexpr uint32_t kDescStride = 0x80;
constexpr uint32_t kChCtrl = 0x00;
constexpr uint32_t kUpdCtrl = 0x48;
constexpr uint32_t kCodeRam = 0x10000;

constexpr uint32_t desc(int channel, uint32_t offset) { return kDescBase + kDescStride * channel + offset; }

// Bits
constexpr uint32_t kGo = 1u << 0;
constexpr uint32_t kArm = 1u << 1;
constexpr uint32_t kSrstTrack = 1u << 0;
constexpr uint32_t kSrstAcq = 1u << 1;
constexpr uint32_t kSrstDumpRing = 1u << 2;
constexpr uint32_t kSrstMeasRing = 1u << 3;
constexpr uint32_t kIrqSlip = 1u << 0;
constexpr uint32_t kIrqLateStart = 1u << 1;
constexpr uint32_t kIrqDumpRing = 1u << 2;
constexpr uint32_t kIrqMeasRing = 1u << 3;
constexpr uint32_t kIrqDumpError = 1u << 4;
constexpr uint32_t kIrqMeasError = 1u << 5;
constexpr uint32_t kIrqEpochDrop = 1u << 6;
constexpr uint32_t kIrqAcqDone = 1u << 7;
constexpr uint32_t kIrqHandoffFail = 1u << 8;
constexpr uint32_t kIrqTimeMark = 1u << 11;
constexpr uint32_t kIrqDumpDrop = 1u << 12;
constexpr uint32_t kIrqRefused = 1u << 13;
constexpr uint32_t kIrqAll = 0x3FFF;

// Acquisition status
constexpr uint32_t kStatusBusy = 1u << 0;
constexpr uint32_t kStatusError = 1u << 2;
constexpr uint32_t kStatusRefused = 1u << 3;
constexpr uint32_t kStatusHoDone = 1u << 5;
constexpr uint32_t kStatusHoOk = 1u << 6;
constexpr uint32_t kStatusRestart = 1u << 15;

// Offsets typed in from the register map must agree with the C header
static_assert(kId == OLT_ID && kIdValue == OLT_ID_VALUE && kCtrl == OLT_CTRL, "global registers");
static_assert(kSoftReset == OLT_SOFT_RESET && kIrqStatus == OLT_IRQ_STATUS && kIrqEnable == OLT_IRQ_ENABLE,
              "global registers");
static_assert(kCountLo == OLT_COUNT_LO && kCountHi == OLT_COUNT_HI && kSlipCount == OLT_SLIP_COUNT, "time base");
static_assert(kEpochStartLo == OLT_EPOCH_START_LO && kEpochStartHi == OLT_EPOCH_START_HI &&
                  kEpochPeriod == OLT_EPOCH_PERIOD && kEpochCtrl == OLT_EPOCH_CTRL,
              "epoch registers");
static_assert(kPpsStartLo == OLT_PPS_START_LO && kPpsStartHi == OLT_PPS_START_HI && kPpsPeriod == OLT_PPS_PERIOD &&
                  kPpsWidth == OLT_PPS_WIDTH && kPpsCtrl == OLT_PPS_CTRL && kTmStatus == OLT_TM_STATUS &&
                  kTmCountLo == OLT_TM_COUNT_LO && kTmCountHi == OLT_TM_COUNT_HI && kIrqTimeMark == OLT_IRQ_TIME_MARK,
              "PPS and time-mark registers");
static_assert(kDumpRing == OLT_DUMP_RING && kMeasRing == OLT_MEAS_RING && kRingBaseLo == OLT_RING_BASE_LO &&
                  kRingBaseHi == OLT_RING_BASE_HI && kRingSize == OLT_RING_SIZE && kRingWrIdx == OLT_RING_WR_IDX &&
                  kRingRdIdx == OLT_RING_RD_IDX && kRingCtrl == OLT_RING_CTRL &&
                  kRingIrqTimeout == OLT_RING_IRQ_TIMEOUT && kRingStatus == OLT_RING_STATUS &&
                  kRingDropCount == OLT_RING_DROP_COUNT,
              "ring registers");
static_assert(kAcqCmd == OLT_ACQ_CMD && kAcqCfg == OLT_ACQ_CFG && kPrewipeRate == OLT_PREWIPE_RATE &&
                  kResampleRate == OLT_RESAMPLE_RATE && kAcqStatus == OLT_ACQ_STATUS &&
                  kNoiseFloor == OLT_NOISE_FLOOR && kCaptureCountLo == OLT_CAPTURE_COUNT_LO &&
                  kCaptureCountHi == OLT_CAPTURE_COUNT_HI && kCaptureFrac == OLT_CAPTURE_FRAC &&
                  kPeakBase == OLT_PEAK_POS(0),
              "acquisition registers");
static_assert(kChActive == OLT_CH_ACTIVE(0) && kChPool == OLT_CH_POOL(0) && kChLate == OLT_CH_LATE(0) &&
                  kLatencyMax == OLT_LATENCY_MAX && kLoopDropCount == OLT_LOOP_DROP_COUNT,
              "channel control registers");
static_assert(desc(95, kChCtrl) == OLT_DESC(95) + OLT_CH_CTRL && kCodeRam == OLT_CODE_RAM_BASE, "descriptors");
static_assert(kGo == OLT_CH_CTRL_GO && kArm == OLT_CH_CTRL_ARM && kSrstTrack == OLT_SRST_TRACK &&
                  kSrstAcq == OLT_SRST_ACQ && kSrstDumpRing == OLT_SRST_DUMP_RING &&
                  kSrstMeasRing == OLT_SRST_MEAS_RING,
              "control bits");
static_assert(kIrqSlip == OLT_IRQ_SLIP && kIrqLateStart == OLT_IRQ_LATE_START && kIrqDumpRing == OLT_IRQ_DUMP_RING &&
                  kIrqMeasRing == OLT_IRQ_MEAS_RING && kIrqDumpError == OLT_IRQ_DUMP_ERROR &&
                  kIrqMeasError == OLT_IRQ_MEAS_ERROR && kIrqEpochDrop == OLT_IRQ_EPOCH_DROP &&
                  kIrqDumpDrop == OLT_IRQ_DUMP_DROP && kIrqAll == OLT_IRQ_ALL,
              "interrupt bits");
static_assert(kIrqAcqDone == OLT_IRQ_ACQ_DONE && kIrqHandoffFail == OLT_IRQ_HANDOFF_FAIL &&
                  kStatusBusy == OLT_ACQ_STATUS_BUSY && kStatusError == OLT_ACQ_STATUS_ERROR &&
                  kStatusRefused == OLT_ACQ_STATUS_REFUSED && kStatusHoDone == OLT_ACQ_STATUS_HO_DONE &&
                  kStatusHoOk == OLT_ACQ_STATUS_HO_OK && kStatusRestart == OLT_ACQ_STATUS_RESTART,
              "acquisition bits");
static_assert(kChRefused == OLT_CH_REFUSED(0) && kIrqRefused == OLT_IRQ_REFUSED, "short-integration refusal");

}  // namespace regmap
