#pragma once

#include <cstdint>

#include "idl_regs.h"

namespace idl {

constexpr uint32_t kRegId = IDL_REG_ID;
constexpr uint32_t kRegVersion = IDL_REG_VERSION;
constexpr uint32_t kRegIrqStatus = IDL_REG_IRQ_STATUS;
constexpr uint32_t kRegIrqEnable = IDL_REG_IRQ_ENABLE;
constexpr uint32_t kRegErrAddrLo = IDL_REG_ERR_ADDR_LO;
constexpr uint32_t kRegErrAddrHi = IDL_REG_ERR_ADDR_HI;
constexpr uint32_t kRegErrInfo = IDL_REG_ERR_INFO;
constexpr uint32_t kRegSliceStatus = IDL_REG_SLICE_STATUS;
constexpr uint32_t kRegMemportCtrl = IDL_REG_MEMPORT_CTRL;
constexpr uint32_t kRegRsvEnable = IDL_REG_RSV_ENABLE;

constexpr uint32_t kIrqMemWriteErr = IDL_IRQ_MEM_WRITE_ERR;
constexpr uint32_t kIrqMemReadErr = IDL_IRQ_MEM_READ_ERR;
constexpr uint32_t kIrqEccUncorr = IDL_IRQ_ECC_UNCORR;
constexpr uint32_t kIrqEccCorr = IDL_IRQ_ECC_CORR;

constexpr uint32_t kErrTypeMemWrite = IDL_ERR_TYPE_MEM_WRITE;
constexpr uint32_t kErrTypeMemRead = IDL_ERR_TYPE_MEM_READ;

inline uint32_t reg_part_mask(int part) { return IDL_REG_PART_MASK(part); }
inline uint32_t reg_event(int slice, int event) { return IDL_REG_EVENT(slice, event); }

}  // namespace idl
