#include <cstdint>
#include <string>
#include <utility>
#include <vector>

#include "harness.h"
#include "regs_model.h"

using namespace regs;

namespace {

// rx_sd high with random words, so no frame is ever found
void drive_quiet_line(Harness& h, RegsModel& model) {
  model.set_signal_present(true);
  h.rx_source = [&h](uint64_t, uint64_t& data, bool& signal) {
    data = h.random();
    signal = true;
  };
  // rx_sd was low through the power-on reset
  h.run_line_cycles(20);
  h.apb_write(kIrqStatus, kEvAll);
  h.run_pclk_cycles(20);
  h.run_line_cycles(200);
}

uint32_t with_psync_dist(uint32_t sync_ctrl, uint32_t distance) {
  return (sync_ctrl & ~HBL_SYNC_CTRL_PSYNC_DIST_MASK) | HBL_FIELD_SET(HBL_SYNC_CTRL_PSYNC_DIST, distance);
}

}  // namespace

// Every clamped line-domain field written at its limit, one past it and at
// the far end of its encoding, each read back against the register model.
HBL_TEST(cover_regs_clamps) {
  RegsModel model(h.width(), h.xgspon());
  RegsChecker check(h, model);
  drive_quiet_line(h, model);

  const uint32_t sync_ctrl = model.stored(kSyncCtrl);
  const std::vector<std::pair<uint32_t, uint32_t>> writes = {
      {kProfileCount, 0},
      {kProfileCount, 1},
      {kProfileCount, kProfiles},
      {kProfileCount, kProfiles + 1},
      {kProfileCount, 0xF},
      {kTodStep, kTodStepMax},
      {kTodStep, kTodStepMax + 1},
      {kTodStep, 0x7FFFFFFF},
      {kTodStep, 0u - kTodStepMax},
      {kTodStep, 0u - kTodStepMax - 1},
      {kTodStep, 0x80000000},
      {kTodStep, 0},
      {kTodSetNs, kTodNsMax},
      {kTodSetNs, kTodNsMax + 1},
      {kTodSetNs, 0xFFFFFFFF},
      {kEqDelay, kEqDelayMax},
      {kEqDelay, kEqDelayMax + 1},
      {kEqDelay, 0xFFFFFFFF},
      {kIssueLead, kIssueLeadMin},
      {kIssueLead, kIssueLeadMin - 1},
      {kIssueLead, 0},
      {kSyncCtrl, with_psync_dist(sync_ctrl, kMaxPsyncDist)},
      {kSyncCtrl, with_psync_dist(sync_ctrl, kMaxPsyncDist + 1)},
      {kSyncCtrl, with_psync_dist(sync_ctrl, 7)},
      {kSyncCtrl, sync_ctrl},
  };
  for (const auto& [address, data] : writes) {
    const std::string where = register_name(address) + " written " + hex(data);
    check.write(address, data, 0xF, where);
    check.read(address, where);
    h.run_line_cycles(h.random_below(20));
  }
}
