#include <algorithm>
#include <random>
#include <set>
#include <string>
#include <vector>

#include "onu_bench.h"

namespace {

using namespace onu;

void expect_at_least(Harness& h, const std::string& what, uint64_t seen, uint64_t least) {
  if (seen < least) {
    h.fail("onu: stimulus gave " + std::to_string(seen) + " " + what + ", expected at least " + std::to_string(least));
  }
}

// distinct values below `bound`, none in `taken`
std::vector<uint32_t> distinct(Harness& h, unsigned count, uint32_t bound, std::set<uint32_t>& taken) {
  std::vector<uint32_t> values;
  while (values.size() < count) {
    const uint32_t value = uint32_t(h.random_below(bound));
    if (taken.insert(value).second) values.push_back(value);
  }
  return values;
}

// both blocks' ID registers: their block identifiers, release 1.2.1, and
// the values of the register headers
void check_ids(OnuBench& bench) {
  Harness& h = bench.h;
  const uint32_t phy = bench.read(HBL_ID_OFFSET);
  if (phy != 0x48420121u) h.fail("onu: the PHY's ID reads " + hex(phy) + ", expected block 0x4842 release 1.2.1");
  if (phy != HBL_ID_VALUE) h.fail("onu: the PHY's ID reads " + hex(phy) + ", the header gives " + hex(HBL_ID_VALUE));
  const uint32_t xgtc = bench.read(xgtc_reg(HBL_XGTC_ID_OFFSET));
  if (xgtc != 0x48580121u) {
    h.fail("onu: the framing sublayer's ID reads " + hex(xgtc) + ", expected block 0x4858 release 1.2.1");
  }
  if (xgtc != HBL_XGTC_ID_VALUE) {
    h.fail("onu: the framing sublayer's ID reads " + hex(xgtc) + ", the header gives " + hex(HBL_XGTC_ID_VALUE));
  }
}

}  // namespace

// The ID registers of both blocks, then table and register writes in the
// payload of a frame under traffic, each taking effect from the next frame:
// Alloc-ID entries added, removed and given random_delay, Port-ID entries
// added, removed and moved to OMCI while the frame carries only ports whose
// entries stay, the ONU-ID changed, unassigned and assigned again, and the
// FEC flags, the random-delay range and the seed changed.
HBL_TEST(onu_tables) {
  OnuBench bench(h, unsigned(h.random_below(unsigned(h.width()))));
  check_ids(bench);
  std::mt19937_64 rng(h.random());
  std::set<uint32_t> used_ports{kPortIdle};
  std::set<uint32_t> used_allocs{0x3FFF};
  const std::vector<uint32_t> steady = distinct(h, 2, 0xFFFF, used_ports);
  const std::vector<uint32_t> moving = distinct(h, 2, 0xFFFF, used_ports);
  const std::vector<uint32_t> allocs = distinct(h, 2, 0x3FFF, used_allocs);
  if (bench.alloc_ids < 3) h.fatal("onu: onu_tables needs three Alloc-ID entries");
  const unsigned last_alloc = bench.alloc_ids - 1;
  const unsigned last_port = bench.ports - 1;

  OnuConfig wanted = bench.config;
  uint32_t onu_id = uint32_t(h.random_below(1023));
  wanted.onu_id = onu_id;
  wanted.onu_id_valid = true;
  wanted.ports[0] = {true, steady[0], true};
  wanted.ports[last_port] = {true, steady[1], false};
  wanted.ports[1] = {true, moving[0], false};
  wanted.allocs[0] = {true, allocs[0], false};
  bench.configure(wanted, 0);
  bench.commit_pair(random_ploam(rng, kOnuIdBroadcast), 1 + uint32_t(h.random_below(2000)), 0);
  bench.delay_bound = 2000;
  bench.reject_grants();
  bench.next_sfc = h.random() & (kFieldMask >> 1);
  bench.keep_predictions = true;

  RandomOptions options;
  options.xgspon = h.xgspon();
  options.max_frames = 60;
  options.header_flip_rate = 0.01;
  options.three_flips = false;

  // frame k carries the ports of `ports[k]` and the Alloc-IDs of both
  // entries, with a PLOAM message for each ONU-ID in `onus[k]`
  const unsigned frame_count = 8;
  const std::vector<std::vector<uint32_t>> ports = {
      {steady[0], steady[1], moving[0], moving[1]}, {steady[0], steady[1]}, {steady[0], steady[1], moving[0], moving[1]},
      {steady[0], moving[1]},                       {steady[0], steady[1], moving[0], moving[1]},
      {steady[0], steady[1], moving[0], moving[1]}, {steady[0], steady[1], moving[0], moving[1]},
      {steady[0], steady[1], moving[0], moving[1]}};
  const uint32_t new_onu_id = (onu_id + 1 + uint32_t(h.random_below(1021))) % 1023;

  bench.line.add_noise(uint64_t(h.width()) * 400 + h.random_below(64));
  bench.send_quiet();
  std::vector<size_t> sent;
  for (unsigned k = 0; k < frame_count; ++k) {
    options.port_ids = ports[k];
    options.alloc_ids = {allocs[0], allocs[1], 1023};
    options.onu_id = k < 4 ? onu_id : new_onu_id;
    XgtcFrameSpec spec = random_frame(rng, options);
    // ports outside the frame's set, drawn at random, go to a steady one
    for (XgemSpec& xgem : spec.xgem) {
      const uint32_t port = xgem.header.port_id;
      const bool listed = std::find(ports[k].begin(), ports[k].end(), port) != ports[k].end();
      if (!listed && used_ports.count(port) && port != kPortIdle) xgem.header.port_id = steady[0];
    }
    for (uint32_t id : {onu_id, new_onu_id}) spec.ploams.push_back(random_ploam(rng, id));
    bench.fit_bwmap(spec.bwmap);
    bench.send(build_frame(spec));
    sent.push_back(bench.line.frames().size() - 1);
  }
  bench.send_quiet();

  bench.start();
  auto between = [&](unsigned k) {
    const TxFrame& frame = bench.line.frames()[sent[k]];
    bench.run_to_middle(frame);
    bench.drain_ploams();
    return frame.spec.sfc + 1;
  };

  // Alloc-IDs: one added with random_delay, the broadcast one added
  uint64_t from = between(0);
  wanted = bench.config;
  wanted.allocs[last_alloc] = {true, allocs[1], true};
  wanted.allocs[1] = {true, 1023, false};
  bench.configure(wanted, from);

  // frame 1 carries no moving port: one removed, one added as OMCI
  from = between(1);
  wanted = bench.config;
  wanted.ports[1].valid = false;
  wanted.ports[2] = {true, moving[1], true};
  bench.configure(wanted, from);

  // Alloc-ID entry 0 removed, the broadcast entry given random_delay, FEC
  // flags and the pair changed
  from = between(2);
  wanted = bench.config;
  wanted.allocs[0].valid = false;
  wanted.allocs[1].random_delay = true;
  wanted.fec_on = 0xF ^ wanted.fec_on ^ unsigned(h.random_below(16));
  bench.configure(wanted, from);
  bench.commit_pair(random_ploam(rng, onu_id), uint32_t(h.random_below(2001)), from);

  // frame 3 carries neither steady[1] nor moving[0], whose entries change
  from = between(3);
  wanted = bench.config;
  wanted.ports[last_port] = {true, moving[0], false};
  wanted.ports[1] = {true, steady[1], false};
  wanted.onu_id = new_onu_id;
  bench.configure(wanted, from);

  // the ONU-ID unassigned, entry 0 back with random_delay
  from = between(4);
  wanted = bench.config;
  wanted.onu_id_valid = false;
  wanted.allocs[0] = {true, allocs[0], true};
  bench.configure(wanted, from);

  // a pair of delay 0 with random_delay entries, then the ONU-ID assigned
  // again
  from = between(5);
  wanted = bench.config;
  wanted.fec_on = unsigned(h.random_below(16));
  bench.configure(wanted, from);
  bench.commit_pair(random_ploam(rng, kOnuIdBroadcast), 0, from);
  from = between(6);
  wanted = bench.config;
  wanted.onu_id_valid = true;
  bench.configure(wanted, from);

  for (unsigned k = 7; k < frame_count; ++k) between(k);
  bench.run_past(bench.line.frames().back());
  bench.finish();

  const EventCounts& totals = bench.predictor.totals();
  expect_at_least(h, "checked grant descriptors", bench.grants.checked(), 20);
  expect_at_least(h, "delayed bursts", bench.predictor.bwmap_stats().delayed, 1);
  if (bench.commit_results != std::vector<bool>{true, true, true}) h.fail("onu: the model refused a pair commit");
  expect_at_least(h, "delivered XGEM frames", totals.frame_delivered, 40);
  expect_at_least(h, "kept PLOAM messages", totals.ploam_received, frame_count);
  bench.report("onu_tables");
}
