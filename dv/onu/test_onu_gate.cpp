#include <algorithm>
#include <string>
#include <vector>

#include "onu_us_env.h"

namespace {

using namespace onu;

// in clear, as the ports have no key type
XgemSpec xgem_frame(Harness& h, uint32_t port_id, uint32_t size) {
  XgemSpec xgem;
  xgem.header.port_id = port_id;
  xgem.header.key_index = 0;
  xgem.header.options = uint32_t(h.random_below(1u << 18));
  xgem.header.lf = h.random_below(2);
  xgem.sdu.resize(size);
  for (uint8_t& byte : xgem.sdu) byte = uint8_t(h.random());
  return xgem;
}

}  // namespace

// Traffic both ways in a few frames, short enough for a netlist. Each frame
// carries XGEM frames of the enabled ports and of other ports beside a map
// of one to three bursts of two T-CONTs. Every XGEM frame for the ONU must
// reach the stream once and as the model predicts, every descriptor,
// verdict, request, packet and burst bit must be the model's, and every SDU
// of a sent burst must be rebuilt by the OLT receiver.
HBL_TEST(onu_gate_traffic) {
  const unsigned frame_count = unsigned(h.plusarg("frames", 4));
  OnuBench bench(h, unsigned(h.random_below(unsigned(h.width()))));
  SduSourceOptions options;
  options.width = unsigned(h.width());
  options.seed = h.random();
  options.tconts[0].max_size = 64;
  options.tconts[0].port_ids = distinct(h, 2, 0xFFFF);
  options.tconts[1].max_size = 1500;
  options.tconts[1].port_ids = distinct(h, 1, 0xFFFF);

  OnuUsEnv env(bench, options);
  const uint32_t onu_id = uint32_t(h.random_below(kOnuIdBroadcast));
  const std::vector<uint32_t> port_ids = distinct(h, 3, 0xFFFF);
  const std::vector<uint32_t> other_ports = distinct(h, 2, 0xFFFF, port_ids);
  bench.configure(bench.random_config(onu_id, port_ids), 0);
  const std::vector<uint32_t> alloc_ids = distinct(h, 2, 1u << 14);
  for (unsigned t = 0; t < 2; ++t) env.set_alloc_entry(t, alloc_ids[t], false);
  std::vector<UsProfile> profiles;
  for (unsigned p = 0; p < h.profiles(); ++p) profiles.push_back(onu_profile(h, unsigned(h.random_below(3))));
  env.set_profiles(profiles);
  env.set_fec(unsigned(h.random_below(16)));
  env.enable();

  // packets on the stream, whether or not the model has predicted them
  uint64_t packets = 0;
  const auto inner_beat = h.on_xgem_beat;
  h.on_xgem_beat = [&packets, inner_beat](const XgemStreamBeat& beat) {
    if (beat.last) ++packets;
    inner_beat(beat);
  };

  // Bursts stay in the first quarter of the frame, so that they fit whatever
  // number of words a StartTime unit holds.
  const uint32_t frame_words = env.frame_words();
  bench.line.add_noise(uint64_t(h.width()) * 300 + h.random_below(64));
  bench.send_quiet();
  bench.send_quiet();
  uint64_t meant = 0;
  size_t last_map = 0;
  for (unsigned f = 0; f < frame_count; ++f) {
    XgtcFrameSpec spec = bench.empty_spec();
    uint32_t cursor = 16 + uint32_t(h.random_below(frame_words / 32));
    const unsigned bursts = 1 + unsigned(h.random_below(3));
    for (unsigned b = 0; b < bursts; ++b) {
      const unsigned count = 1 + unsigned(h.random_below(2));
      const unsigned profile = unsigned(h.random_below(std::min(4u, h.profiles())));
      uint32_t words = 2;
      for (unsigned k = 0; k < count; ++k) {
        Allocation allocation;
        allocation.alloc_id = alloc_ids[h.random_below(2)];
        allocation.start_time = k == 0 ? cursor : kStartTimeChain;
        allocation.grant_size = 1 + uint32_t(h.random_below(120));
        allocation.profile = profile;
        allocation.dbru = h.random_below(2) == 0;
        spec.bwmap.push_back(allocation);
        words += allocation.grant_size;
      }
      cursor += words + (words + kUsCodewordWords - 1) / kUsCodewordWords * kUsParityWords + 60 +
                uint32_t(h.random_below(200));
    }

    // the ONU's frames from empty to long, and other ports' among them
    const unsigned listed = 6 + unsigned(h.random_below(6));
    for (unsigned k = 0; k < listed; ++k) {
      const uint32_t size = k == 0 ? 0 : uint32_t(h.random_below(h.random_below(4) == 0 ? 2001 : 65));
      if (h.random_below(5) == 0) {
        spec.xgem.push_back(xgem_frame(h, other_ports[h.random_below(other_ports.size())], size));
      } else {
        spec.xgem.push_back(xgem_frame(h, port_ids[h.random_below(port_ids.size())], size));
        ++meant;
      }
    }
    last_map = bench.line.frames().size();
    bench.send(build_frame(spec));
  }

  env.start();
  bench.run_past(bench.line.frames()[last_map]);
  env.run_out();
  env.finish();
  bench.predict_now();
  bench.stream.finish();
  for (const std::string& error : bench.stream.errors()) h.fail("onu_gate: " + error);
  env.report("onu_gate_traffic");
  bench.report("onu_gate_traffic");

  if (packets != meant || bench.stream.frames_checked() != meant) {
    h.fail("onu_gate: " + std::to_string(packets) + " XGEM frames on the stream, " +
           std::to_string(bench.stream.frames_checked()) + " checked against the model, " + std::to_string(meant) +
           " sent to the ONU's ports");
  }
  const OnuUsStats& stats = env.stats();
  expect_at_least(h, "onu_gate", "sent bursts", stats.sent, frame_count);
  expect_at_least(h, "onu_gate", "rebuilt SDUs", stats.sdus, frame_count);
}
