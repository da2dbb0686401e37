#pragma once

#include <cstdint>

#include "bzm_regs.h"

// REGISTER OFFSETS
constexpr uint32_t kRegId = BZM_ID_OFFSET;
constexpr uint32_t kRegCtrl = BZM_CTRL_OFFSET;
constexpr uint32_t kRegFairPeriod = BZM_FAIR_PERIOD_OFFSET;
constexpr uint32_t kRegErrStatus = BZM_ERR_STATUS_OFFSET;
constexpr uint32_t kRegIrqEnable = BZM_IRQ_ENABLE_OFFSET;
constexpr uint32_t kRegFwtCtrl = BZM_FWT_CTRL_OFFSET;
constexpr uint32_t kRegCntCtrl = BZM_CNT_CTRL_OFFSET;
constexpr uint32_t kRegCntMerge = BZM_CNT_MERGE_OFFSET;
constexpr uint32_t kRegCntAcqStall = BZM_CNT_ACQ_STALL_OFFSET;
constexpr uint32_t kRegCntRdBytesLo = BZM_CNT_RD_BYTES_LO_OFFSET;
constexpr uint32_t kRegCntRdBytesHi = BZM_CNT_RD_BYTES_HI_OFFSET;
constexpr uint32_t kRegCntWrBytesLo = BZM_CNT_WR_BYTES_LO_OFFSET;
constexpr uint32_t kRegCntWrBytesHi = BZM_CNT_WR_BYTES_HI_OFFSET;
constexpr uint32_t kRegCntRdErr = BZM_CNT_RD_ERR_OFFSET;
constexpr uint32_t kRegCntWrErr = BZM_CNT_WR_ERR_OFFSET;
constexpr uint32_t kRegCntPoisonDrop = BZM_CNT_POISON_DROP_OFFSET;
constexpr uint32_t kRegRegionBase = BZM_REGION_BASE_LO_OFFSET(0);
constexpr uint32_t kRegRegionStride = BZM_REGION_STRIDE;
constexpr uint32_t kRegRegionBaseLo = BZM_REGION_BASE_LO_OFFSET(0) - kRegRegionBase;
constexpr uint32_t kRegRegionBaseHi = BZM_REGION_BASE_HI_OFFSET(0) - kRegRegionBase;
constexpr uint32_t kRegRegionLimitLo = BZM_REGION_LIMIT_LO_OFFSET(0) - kRegRegionBase;
constexpr uint32_t kRegRegionLimitHi = BZM_REGION_LIMIT_HI_OFFSET(0) - kRegRegionBase;
constexpr uint32_t kRegRegionCtrl = BZM_REGION_CTRL_OFFSET(0) - kRegRegionBase;

inline uint32_t reg_cnt_alloc(int group) { return BZM_CNT_ALLOC_OFFSET(group); }

constexpr uint32_t kIdValue = BZM_ID_VALUE;
constexpr uint32_t kFairPeriodReset = BZM_FAIR_PERIOD_RESET;

// ERR_STATUS BITS
constexpr uint32_t kErrRd = BZM_ERR_STATUS_RD_ERR_MASK;
constexpr uint32_t kErrWr = BZM_ERR_STATUS_WR_ERR_MASK;
constexpr uint32_t kErrPoisonDrop = BZM_ERR_STATUS_POISON_DROP_MASK;
constexpr uint32_t kErrFwtFull = BZM_ERR_STATUS_FWT_FULL_MASK;

// CTRL BITS
constexpr uint32_t kCtrlCleanBusy = BZM_CTRL_CLEAN_BUSY_MASK;

inline uint32_t region_reg(int region, uint32_t offset) {
  return kRegRegionBase + kRegRegionStride * uint32_t(region) + offset;
}
