#include <functional>
#include <string>
#include <vector>

#include "harness.h"
#include "regs_model.h"

using namespace regs;

namespace {

// rx_sd low and rx_data 0, or rx_sd high with random words, which never hold
// a PSync within the largest match distance
void drive_quiet_line(Harness& h, RegsModel& model, bool random_words) {
  model.set_signal_present(random_words);
  if (random_words) {
    h.rx_source = [&h](uint64_t, uint64_t& data, bool& signal) {
      data = h.random();
      signal = true;
    };
    // rx_sd was low through the power-on reset
    h.run_line_cycles(20);
    h.apb_write(kIrqStatus, kEvAll);
  } else {
    h.rx_source = [](uint64_t, uint64_t& data, bool& signal) {
      data = 0;
      signal = false;
    };
  }
}

uint32_t random_unlisted(Harness& h) {
  while (true) {
    const uint32_t offset = h.random_below(0x1000) & 0xFFC;
    if (!find_register(offset)) return offset;
  }
}

uint32_t random_listed(Harness& h) {
  const auto& map = register_map();
  return map[h.random_below(map.size())].offset;
}

uint32_t random_rw(Harness& h) {
  std::vector<uint32_t> list;
  for (const RegInfo& info : register_map())
    if (info.access == Access::kReadWrite || info.access == Access::kCommand)
      list.push_back(info.offset);
  return list[h.random_below(list.size())];
}

// data biased toward the interesting values of each register
uint32_t pick_data(Harness& h, uint32_t offset) {
  uint32_t data = static_cast<uint32_t>(h.random());
  switch (h.random_below(6)) {
    case 0:
      data = 0;
      break;
    case 1:
      data = 0xFFFFFFFF;
      break;
    default:
      break;
  }
  if (h.random_below(3) != 0) return data;

  // values at and around the clamps
  const auto near = [&h](uint32_t value) {
    return value + static_cast<uint32_t>(h.random_below(5)) - 2;
  };
  switch (offset) {
    case kSyncCtrl:
      data = (data & ~HBL_SYNC_CTRL_PSYNC_DIST_MASK) |
             HBL_FIELD_SET(HBL_SYNC_CTRL_PSYNC_DIST, kMaxPsyncDist + 1 + h.random_below(7 - kMaxPsyncDist));
      break;
    case kEqDelay:
      data = near(kEqDelayMax);
      break;
    case kIssueLead:
      data = near(kIssueLeadMin);
      break;
    case kProfileCount:
      data = (data & ~HBL_PROFILE_COUNT_COUNT_MASK) | static_cast<uint32_t>(h.random_below(16));
      break;
    case kTodSetNs:
      data = near(kTodNsMax + 1);
      break;
    case kTodStep:
      data = h.random_below(2) ? near(kTodStepMax) : 0u - near(kTodStepMax);
      break;
    case kProfileBank:
      data = h.random_below(2) ? kBankCommit : data & ~kBankCommit;
      break;
    case kTodCtrl:
      data = 1u << h.random_below(5);
      break;
    default:
      break;
  }
  return data;
}

uint32_t with_low_bits(Harness& h, uint32_t offset) {
  return h.random_below(4) == 0 ? offset | static_cast<uint32_t>(h.random_below(4)) : offset;
}

void idle_gap(Harness& h) {
  switch (h.random_below(8)) {
    case 0:
    case 1:
    case 2:
      break;
    case 3:
      h.run_line_cycles(1 + h.random_below(40));
      break;
    default:
      h.run_pclk_cycles(h.random_below(4));
      break;
  }
}

void settle(Harness& h) {
  h.run_pclk_cycles(20);
  h.run_line_cycles(200);
}

}  // namespace

HBL_TEST(regs_random) {
  RegsModel model(h.width(), h.xgspon());
  RegsChecker check(h, model);
  const bool random_words = h.plusarg("rx_random", 0) != 0;
  drive_quiet_line(h, model, random_words);
  h.set_watchdog(50'000'000);
  settle(h);

  check.read_all("after reset");

  const uint64_t operations = h.plusarg("operations", 3000);
  for (uint64_t step = 0; step < operations; step++) {
    const std::string where = "operation " + std::to_string(step);
    const uint64_t kind = h.random_below(100);
    if (kind < 30) {
      const uint32_t offset = random_listed(h);
      check.write(with_low_bits(h, offset), pick_data(h, offset), 0xF, where);
    } else if (kind < 40) {
      const uint32_t offset = random_rw(h);
      check.write(with_low_bits(h, offset), pick_data(h, offset), 0xF, where);
      check.read(offset, where + " readback");
    } else if (kind < 70) {
      check.read(with_low_bits(h, random_listed(h)), where);
    } else if (kind < 80) {
      // a write with a strobe clear changes nothing
      const uint32_t offset = h.random_below(2) ? random_rw(h) : random_listed(h);
      const uint8_t strobe = static_cast<uint8_t>(h.random_below(15));
      check.write(offset, pick_data(h, offset), strobe, where);
      check.read(offset, where + " after strobe error");
    } else if (kind < 88) {
      const uint32_t offset = random_unlisted(h);
      if (h.random_below(2))
        check.write(with_low_bits(h, offset), static_cast<uint32_t>(h.random()), 0xF, where);
      else
        check.read(with_low_bits(h, offset), where);
    } else if (kind < 92) {
      check.write(kIrqStatus, pick_data(h, kIrqStatus), 0xF, where);
      check.read(kIrqStatus, where + " after clear");
    } else if (kind < 96) {
      check.write(kCdcStatus, pick_data(h, kCdcStatus), 0xF, where);
      check.read(kCdcStatus, where + " after clear");
    } else {
      check.write(kSnapshot, pick_data(h, kSnapshot), 0xF, where);
      check.read(kSnapshot, where + " snapshot");
    }
    idle_gap(h);
    // only SIGNAL_LOST can be set, and irq trails IRQ_ENABLE by a synchronizer
    const bool may_be_high = !random_words && (model.stored(kIrqEnable) & kEvSignalLost);
    if (h.irq() && !may_be_high) {
      h.run_pclk_cycles(6);
      if (h.irq()) h.fail(where + ": irq high with no enabled event");
    }
  }

  settle(h);
  check.read_all("at the end");
}

HBL_TEST(regs_line_reset) {
  RegsModel model(h.width(), h.xgspon());
  RegsChecker check(h, model);
  drive_quiet_line(h, model, h.plusarg("rx_random", 0) != 0);
  h.set_watchdog(50'000'000);
  settle(h);
  check.read_all("after power-on reset");

  const uint64_t rounds = h.plusarg("rounds", 12);
  for (uint64_t round = 0; round < rounds; round++) {
    const std::string where = "round " + std::to_string(round);
    check.write_all_random(where + " setup");
    check.read_all(where + " setup");

    // the reset holds the line registers at their reset values and every
    // line-domain access fails from the first pclk cycle on
    h.set_line_reset(true);
    model.reset_line();
    model.set_line_in_reset(true);
    h.run_pclk_cycles(h.random_below(3));
    if (h.random_below(2)) {
      const uint32_t offset = random_rw(h);
      check.write(offset, pick_data(h, offset), 0xF, where + " early in reset");
    } else {
      check.read(random_listed(h) | 0x100, where + " early in reset");
    }
    h.run_pclk_cycles(8);

    check.read(kCdcStatus, where + " in reset");
    check.read(kId, where + " in reset");
    check.read(kBuild, where + " in reset");
    const uint64_t accesses = 10 + h.random_below(20);
    for (uint64_t i = 0; i < accesses; i++) {
      const uint32_t offset = random_listed(h);
      if (h.random_below(2))
        check.write(offset, pick_data(h, offset), 0xF, where + " in reset");
      else
        check.read(offset, where + " in reset");
      idle_gap(h);
    }
    if (h.irq()) h.fail(where + ": irq high in line reset");

    h.set_line_reset(false);
    h.run_pclk_cycles(9);
    model.set_line_in_reset(false);
    check.read(kCdcStatus, where + " after release");
    check.read_all(where + " after release");
  }
}

namespace {

// irq follows IRQ_STATUS and IRQ_ENABLE through a synchronizer; a sample is
// taken again when an event lands while it is being taken
void check_irq_level(Harness& h, const std::string& where) {
  for (int attempt = 0; attempt < 4; attempt++) {
    uint32_t status = 0;
    uint32_t enable = 0;
    uint32_t status_after = 0;
    h.apb_read(kIrqStatus, status);
    h.apb_read(kIrqEnable, enable);
    h.run_pclk_cycles(8);
    const bool level = h.irq();
    h.apb_read(kIrqStatus, status_after);
    if (status_after != status) continue;
    const bool expected = (status & enable & kEvAll) != 0;
    if (level != expected)
      h.fail(where + ": irq " + std::to_string(level) + " with IRQ_STATUS " + hex(status) +
             " and IRQ_ENABLE " + hex(enable));
    return;
  }
  h.fail(where + ": IRQ_STATUS kept changing");
}

}  // namespace

HBL_TEST(irq) {
  RegsModel model(h.width(), h.xgspon());
  RegsChecker check(h, model);
  const unsigned offset = static_cast<unsigned>(h.random_below(h.width()));
  LineFrameSource source(h.width(), h.seed(), offset);
  bool signal = true;
  bool frames = false;
  h.rx_source = [&](uint64_t, uint64_t& data, bool& sd) {
    data = frames ? source.next_word() : h.random();
    sd = signal;
  };
  const uint64_t frame_words = source.words_per_frame();
  h.set_watchdog(60 * frame_words);
  model.set_signal_present(true);

  // quiet line: enables read back and irq stays low
  h.run_line_cycles(100);
  check.write(kIrqStatus, kEvAll, 0xF, "quiet");
  for (int i = 0; i < 20; i++) {
    check.write(kIrqEnable, static_cast<uint32_t>(h.random()), 0xF, "quiet");
    check.read(kIrqEnable, "quiet");
    check.read(kIrqStatus, "quiet");
    h.run_line_cycles(h.random_below(200));
    if (h.irq()) h.fail("irq high with no event");
  }
  if (h.plusarg("quiet_only", 0)) return;

  check.write(kIrqEnable, 0, 0xF, "frames");
  frames = true;

  auto read = [&](uint32_t offset_read) {
    uint32_t value = 0;
    if (h.apb_read(offset_read, value)) h.fail("read " + register_name(offset_read) + " failed");
    return value;
  };
  auto wait_status = [&](uint32_t bits, uint64_t frames_limit, const std::string& what) {
    const uint64_t limit = h.line_cycle() + frames_limit * frame_words;
    while (h.line_cycle() < limit) {
      if ((read(kIrqStatus) & bits) == bits) return true;
      h.run_line_cycles(1000);
    }
    h.fail(what + ": IRQ_STATUS " + hex(read(kIrqStatus)) + " lacks " + hex(bits) +
           " (bit offset " + std::to_string(offset) + ")");
    return false;
  };
  // the event sets its bit; irq follows the enable; W1C clears only that bit
  auto exercise = [&](uint32_t bit, const std::string& what) {
    const uint32_t before = read(kIrqStatus);
    if (!(before & bit)) return;
    h.apb_write(kIrqEnable, kEvAll & ~bit);
    check_irq_level(h, what + " other bits enabled");
    h.apb_write(kIrqEnable, bit);
    h.run_pclk_cycles(8);
    if (!h.irq()) h.fail(what + ": irq low with its bit set and enabled");
    h.apb_write(kIrqStatus, 0);
    if (!(read(kIrqStatus) & bit)) h.fail(what + ": writing 0 cleared the bit");
    h.apb_write(kIrqStatus, bit);
    const uint32_t after = read(kIrqStatus);
    if (after & bit) h.fail(what + ": bit still set after writing 1");
    h.run_pclk_cycles(8);
    if (h.irq()) h.fail(what + ": irq high after the bit was cleared");
    h.apb_write(kIrqEnable, 0);
  };

  h.run_line_cycles(200);
  h.apb_write(kIrqStatus, kEvAll);
  if (read(kIrqStatus) != 0) h.fail("IRQ_STATUS not clear with frames starting");

  // sync and the first PON-ID
  if (wait_status(kEvSyncGained | kEvPonidChange, 4, "sync")) {
    const uint32_t status = read(kIrqStatus);
    if (status & ~(kEvSyncGained | kEvPonidChange))
      h.fail("unexpected events at sync: IRQ_STATUS " + hex(status));
    if (h.irq()) h.fail("irq high with nothing enabled");
    exercise(kEvSyncGained, "SYNC_GAINED");
    exercise(kEvPonidChange, "PONID_CHANGE");
  }

  struct Case {
    uint32_t bit;
    const char* name;
    std::function<void()> cause;
  };
  const std::vector<Case> cases = {
      {kEvPsyncMissed, "PSYNC_MISSED", [&] { source.break_psync(1); }},
      {kEvSfcJump, "SFC_JUMP", [&] { source.set_sfc(source.current_sfc() + 1000); }},
      {kEvPonidChange, "PONID_CHANGE", [&] { source.set_ponid(h.random()); }},
      {kEvSfcHecFail, "SFC_HEC_FAIL", [&] { source.break_sfc(1); }},
      {kEvPonidHecFail, "PONID_HEC_FAIL", [&] { source.break_ponid(1); }},
      {kEvUncorrectable, "UNCORRECTABLE", [&] { source.break_codeword(1); }},
      {kEvIntervalDone, "INTERVAL_DONE", [&] { h.apb_write(kBerInterval, 1); }},
      // an uncorrectable codeword counts 128, so a threshold of 1 sets the
      // flag and a clean interval clears it again
      {kEvSfSet, "SF_SET", [&] {
         h.apb_write(kSfSet, 1);
         source.break_codeword(2);
       }},
      {kEvSfClear, "SF_CLEAR", [] {}},
      {kEvSdSet, "SD_SET", [&] {
         h.apb_write(kSfSet, 0xFFFFFFFF);
         h.apb_write(kSdSet, 1);
         source.break_codeword(2);
       }},
      {kEvSdClear, "SD_CLEAR", [] {}},
  };
  for (const Case& item : cases) {
    item.cause();
    if (wait_status(item.bit, 6, item.name)) exercise(item.bit, item.name);
  }
  h.apb_write(kBerInterval, 0);
  h.run_line_cycles(frame_words);
  h.apb_write(kIrqStatus, kEvAll);

  // loss of frame and re-sync
  source.break_psync(3);
  if (wait_status(kEvFrameLost | kEvPsyncMissed, 6, "FRAME_LOST")) exercise(kEvFrameLost, "FRAME_LOST");
  if (wait_status(kEvSyncGained, 4, "re-sync after FRAME_LOST")) exercise(kEvSyncGained, "SYNC_GAINED");

  // loss of signal in mid-frame truncates the frame in delivery
  h.apb_write(kIrqStatus, kEvAll);
  h.run_line_cycles(frame_words / 3);
  signal = false;
  h.run_line_cycles(100);
  if ((read(kSyncStatus) & (kSyncLos | kSyncStateMask)) != kSyncLos)
    h.fail("SYNC_STATUS " + hex(read(kSyncStatus)) + " with rx_sd low");
  signal = true;
  if (wait_status(kEvSignalLost | kEvFrameTruncated, 1, "SIGNAL_LOST")) {
    exercise(kEvSignalLost, "SIGNAL_LOST");
    exercise(kEvFrameTruncated, "FRAME_TRUNCATED");
  }
  if (wait_status(kEvSyncGained, 4, "re-sync after SIGNAL_LOST")) exercise(kEvSyncGained, "SYNC_GAINED");

  // every source enabled at once
  h.apb_write(kIrqEnable, kEvAll);
  check_irq_level(h, "all enabled");
  h.apb_write(kIrqStatus, kEvAll);
  check_irq_level(h, "all cleared");
}

// status, capture and snapshot registers with frames on the line
HBL_TEST(regs_traffic) {
  const unsigned offset = static_cast<unsigned>(h.random_below(h.width()));
  LineFrameSource source(h.width(), h.seed(), offset);
  h.rx_source = [&source](uint64_t, uint64_t& data, bool& sd) {
    data = source.next_word();
    sd = true;
  };
  const uint64_t frame_words = source.words_per_frame();
  h.set_watchdog(30 * frame_words);

  auto read = [&](uint32_t address) {
    uint32_t value = 0;
    if (h.apb_read(address, value)) h.fail("read " + register_name(address) + " failed");
    return value;
  };
  auto expect = [&](uint32_t address, uint32_t value, const std::string& where) {
    const uint32_t seen = read(address);
    if (seen != value)
      h.fail(where + ": " + register_name(address) + " reads " + hex(seen) + ", expected " +
             hex(value));
    return seen;
  };

  // sync at the source's bit offset
  const uint64_t limit = h.line_cycle() + 4 * frame_words;
  while ((read(kSyncStatus) & kSyncStateMask) != HBL_SYNC_STATE_SYNC && h.line_cycle() < limit)
    h.run_line_cycles(1000);
  expect(kSyncStatus, 2 | (offset << kSyncOffsetShift), "in sync");
  expect(kStatsStatus, 0, "in sync");

  // counters read 0 until the first snapshot
  for (uint32_t address = kCountersFirst; address <= kCountersLast; address += 4)
    expect(address, 0, "before any snapshot");

  // PON-ID with its known flag
  h.run_line_cycles(frame_words);
  const uint64_t ponid = source.ponid();
  expect(kPonidLo, static_cast<uint32_t>(ponid), "PON-ID");
  expect(kPonidHi, static_cast<uint32_t>(ponid >> 32) | HBL_PONID_HI_KNOWN_MASK, "PON-ID");

  // a snapshot copies the counters at once and they hold until the next one
  h.apb_write(kSnapshot, 1);
  const uint32_t delivered = read(kFramesDelivered);
  if (delivered == 0) h.fail("FRAMES_DELIVERED is 0 after a snapshot in sync");
  for (uint32_t address : {kCorrectedSymbols, kUncorrectableCws, kFramesDiscarded,
                           kFramesTruncated, kPsyncMissed, kSfcHecFails, kSfcJumps})
    expect(address, 0, "clean line");
  h.run_line_cycles(2 * frame_words);
  expect(kFramesDelivered, delivered, "two frames after the snapshot");
  h.apb_write(kSnapshot, 0xFFFFFFFE);
  expect(kFramesDelivered, delivered, "after writing SNAPSHOT without bit 0");
  h.apb_write(kSnapshot, 1);
  const uint32_t later = read(kFramesDelivered);
  if (later < delivered + 1 || later > delivered + 3)
    h.fail("FRAMES_DELIVERED went from " + std::to_string(delivered) + " to " +
           std::to_string(later) + " over two frames");
  expect(kSnapshot, 0, "SNAPSHOT");

  // SFC_LO captures the upper bits for the next SFC_HI read, across a carry
  // into bit 32
  source.set_sfc(0xFFFFFFFDull);
  uint64_t last_pair = 0;
  bool captured = false;
  const uint64_t sfc_limit = h.line_cycle() + 8 * frame_words;
  while (!captured && h.line_cycle() < sfc_limit) {
    const uint32_t low = read(kSfcLo);
    const uint32_t high = read(kSfcHi);
    const uint64_t pair = (static_cast<uint64_t>(high) << 32) | low;
    if (high & ~HBL_SFC_HI_SFC_MASK) h.fail("SFC_HI " + hex(high) + " has bits above 18");
    // the SFC jumps to the new run first
    const bool in_run = pair >= 0xFFFFFFFDull && pair < 0x100000010ull;
    if (in_run && pair < last_pair) h.fail("SFC went backwards");
    if (in_run) last_pair = pair;
    if (low == 0xFFFFFFFF && high == 0) {
      h.run_line_cycles(frame_words + frame_words / 4);
      expect(kSfcHi, 0, "SFC_HI after the carry, captured before it");
      const uint32_t new_low = read(kSfcLo);
      if (new_low > 1) h.fail("SFC_LO " + hex(new_low) + " after the carry");
      expect(kSfcHi, 1, "SFC_HI after the carry");
      captured = true;
    } else {
      h.run_line_cycles(frame_words / 8);
    }
  }
  if (!captured) h.fail("SFC never read 0xFFFFFFFF");
}

// identification and build registers, field by field, after power-on reset
// and after a line reset
HBL_TEST(regs_id) {
  h.set_watchdog(1'000'000);
  settle(h);

  const auto check_id = [&h](const std::string& where) {
    uint32_t id = 0;
    uint32_t build = 0;
    if (h.apb_read(HBL_ID_OFFSET, id)) h.fail(where + ": ID read ended with PSLVERR");
    if (h.apb_read(HBL_BUILD_OFFSET, build)) h.fail(where + ": BUILD read ended with PSLVERR");
    if (HBL_FIELD_GET(id, HBL_ID_BLOCK) != 0x4842u) h.fail(where + ": ID block " + hex(id));
    if (HBL_FIELD_GET(id, HBL_ID_MAJOR) != 1u || HBL_FIELD_GET(id, HBL_ID_MINOR) != 2u ||
        HBL_FIELD_GET(id, HBL_ID_PATCH) != 1u)
      h.fail(where + ": ID release " + hex(id) + ", expected 1.2.1");
    if (id != HBL_ID_VALUE) h.fail(where + ": ID " + hex(id) + " differs from the header");

    const unsigned fields[][2] = {
        {HBL_FIELD_GET(build, HBL_BUILD_WIDTH), static_cast<unsigned>(h.width())},
        {HBL_FIELD_GET(build, HBL_BUILD_XGSPON), h.xgspon() ? 1u : 0u},
        {HBL_FIELD_GET(build, HBL_BUILD_MAX_EQD_FRAMES), h.max_eqd_frames()},
        {HBL_FIELD_GET(build, HBL_BUILD_PROFILES), h.profiles()},
        {HBL_FIELD_GET(build, HBL_BUILD_MAX_PSYNC_DIST), h.max_psync_dist()},
        {HBL_FIELD_GET(build, HBL_BUILD_MAX_GRANTS), h.max_grants()},
    };
    for (const auto& field : fields)
      if (field[0] != field[1]) h.fail(where + ": BUILD " + hex(build) + " field " + num(field[0]) + ", expected " + num(field[1]));
  };

  check_id("after power-on reset");

  // both are APB-domain registers, so they read without error in line reset
  h.set_line_reset(true);
  h.run_pclk_cycles(10);
  check_id("in line reset");
  h.set_line_reset(false);
  settle(h);
  check_id("after line reset");

  // writes are ignored without error
  if (h.apb_write(HBL_ID_OFFSET, 0)) h.fail("write to ID ended with PSLVERR");
  if (h.apb_write(HBL_BUILD_OFFSET, 0)) h.fail("write to BUILD ended with PSLVERR");
  check_id("after writes");
}
