// Register offsets and fields of the APB register file
#pragma once

#include <cstdint>

namespace apb {

constexpr uint32_t kId = 0x000;
constexpr uint32_t kVersion = 0x004;
constexpr uint32_t kCtrl = 0x008;
constexpr uint32_t kStatus = 0x00c;
constexpr uint32_t kIrqStatus = 0x010;
constexpr uint32_t kIrqEnable = 0x014;
constexpr uint32_t kPushError = 0x018;
constexpr uint32_t kDoneId = 0x01c;

// Shadow set, copied into the ring by PUSH
constexpr uint32_t kPicId = 0x040;
constexpr uint32_t kPicSize = 0x044;
constexpr uint32_t kPicFormat = 0x048;
constexpr uint32_t kPicQp = 0x04c;
constexpr uint32_t kBaseYLo = 0x050;
constexpr uint32_t kBaseYHi = 0x054;
constexpr uint32_t kBaseCbLo = 0x058;
constexpr uint32_t kBaseCbHi = 0x05c;
constexpr uint32_t kBaseCrLo = 0x060;
constexpr uint32_t kBaseCrHi = 0x064;
constexpr uint32_t kStride = 0x068;
constexpr uint32_t kPicSearch = 0x06c;
constexpr uint32_t kPicRmdCap = 0x070;
constexpr uint32_t kPicRdoCount = 0x074;
constexpr uint32_t kPicGuard = 0x078;

// Reset values of the search settings
constexpr uint32_t kPicSearchReset = 0x00003540;
constexpr uint32_t kPicRmdCapReset = 0x000aaaaa;
constexpr uint32_t kPicRdoCountReset = 0x000002fe;
constexpr uint32_t kPicGuardReset = 0x0a280a28;

// Rate table banks
constexpr uint32_t kTableBank[2] = {0x400, 0x800};
constexpr uint32_t kLambdaRdo = 0x000;
constexpr uint32_t kLambdaRmd = 0x100;
constexpr uint32_t kCosts = 0x200;

constexpr uint32_t kCtrlPush = 1u << 0;
constexpr uint32_t kStatusIdle = 1u << 0;
constexpr uint32_t kIrqPicDone = 1u << 0;
constexpr uint32_t kIrqPushRefused = 1u << 1;
constexpr uint32_t kIrqUnmapped = 1u << 2;

}  // namespace apb
