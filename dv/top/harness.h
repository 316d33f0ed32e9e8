#ifndef HBL_DV_TOP_HARNESS_H
#define HBL_DV_TOP_HARNESS_H

#include <array>
#include <cstdint>
#include <functional>
#include <memory>
#include <string>
#include <vector>

#ifndef HBL_W
#define HBL_W 64
#endif
#ifndef HBL_XGS
#define HBL_XGS 1
#endif

// the rest of the build's configuration struct, as hbl_pkg gives it
#ifndef HBL_MAX_GRANTS
#define HBL_MAX_GRANTS 32
#endif
#ifndef HBL_MAX_EQD_FRAMES
#define HBL_MAX_EQD_FRAMES 4
#endif
#ifndef HBL_PROFILES
#define HBL_PROFILES 4
#endif
#ifndef HBL_MAX_PSYNC_DIST
#define HBL_MAX_PSYNC_DIST 4
#endif

struct AxiBeat {
  uint64_t cycle;  // line cycle at which tvalid was sampled
  uint64_t data;   // W bits (upper bits 0 at W = 32)
  bool last;
  uint64_t sfc;  // tuser fields, decoded per hbl_ds_tuser_t
  unsigned cw_index;
  unsigned corrected;
  bool uncorrectable, truncated, sof;
};

// a beat of the subsystem's XGEM stream (harness built with HBL_ONU)
struct XgemStreamBeat {
  uint64_t cycle;
  uint64_t data;  // W bits, first byte in bits W-1 to W-8
  uint32_t keep;  // W/8 bits, bit W/8-1 for the first byte
  bool last;
  std::array<uint32_t, 4> user;  // hbl_xgem_tuser_t, 106 bits, bits 31..0 in word 0
};

// Upstream and time-of-day inputs of one line cycle. Wide values are little
// endian in 32-bit words: word 0 holds bits 31..0.
struct LineInputs {
  bool tx_strobe = false;
  bool grant_req_valid = false;
  std::array<uint32_t, 4> grant_req{};  // hbl_grant_req_t, 111 bits
  bool s_axis_tvalid = false;
  std::array<uint32_t, 4> s_axis_tdata{};  // 2W bits
  uint32_t s_axis_tkeep = 0;               // 2W/32 bits
  bool s_axis_tlast = false;
  // SDU source and dying gasp (subsystem harness only)
  bool sdu_req_ready = false;
  bool s_sdu_tvalid = false;
  std::array<uint32_t, 4> s_sdu_tdata{};  // 2W bits
  uint32_t s_sdu_tkeep = 0;               // 2W/8 bits
  bool s_sdu_tlast = false;
  std::array<uint32_t, 2> s_sdu_tuser{};  // hbl_sdu_tuser_t
  bool dying_gasp = false;
};

// The grant and payload link between the PHY and the framing sublayer inside
// hbl_onu, and the SDU request port, as sampled at one line clock edge
// (subsystem harness only).
struct OnuLink {
  bool grant_valid = false;
  bool grant_ready = false;
  std::array<uint32_t, 4> grant{};  // hbl_grant_req_t
  bool rsp_valid = false;
  uint32_t rsp = 0;  // hbl_grant_rsp_t
  bool us_tvalid = false;
  bool us_tready = false;
  std::array<uint32_t, 4> us_tdata{};  // 2W bits
  uint32_t us_tkeep = 0;               // 2W/32 bits
  bool us_tlast = false;
  bool sdu_req_valid = false;
  uint32_t sdu_req = 0;  // hbl_sdu_req_t
  bool s_sdu_tready = false;
};

// Upstream and time-of-day outputs as sampled at one line clock edge, the
// inputs applied for that edge beside them.
struct LineOutputs {
  uint64_t cycle = 0;
  uint64_t tx_data = 0;  // W bits
  uint64_t tx_en = 0;    // W bits
  bool grant_req_ready = false;
  bool grant_rsp_valid = false;
  uint32_t grant_rsp = 0;  // hbl_grant_rsp_t, 13 bits
  bool s_axis_tready = false;
  bool pps = false;
  uint64_t tod_sec = 0;
  uint32_t tod_ns = 0;
  bool line_active = false;
  OnuLink link;
  LineInputs inputs;
};

class HarnessCore;

// Time runs in integer picoseconds. Both clocks start at random phases drawn
// from the seed and every edge is evaluated in time order. Inputs for a line
// cycle are applied before its rising edge, outputs are sampled as they stand
// at that edge (the value a receiving flop would take), and the callbacks run
// after it. The APB master changes its outputs just after a pclk rising edge.
//
// The constructor holds both resets for 16 cycles of each clock
// (+reset_cycles=N), releases them, then runs 16 pclk cycles and 16 line
// cycles, so a test starts with both domains out of reset and line-domain
// accesses allowed.
class Harness {
 public:
  Harness(int argc, char** argv);  // +seed=N +test=NAME +line_period_ps= +pclk_period_ps=
  ~Harness();
  uint64_t seed() const;
  int width() const;  // 32 or 64
  bool xgspon() const;
  unsigned max_grants() const;
  unsigned max_eqd_frames() const;
  unsigned profiles() const;
  unsigned max_psync_dist() const;
  std::string test_name() const;

  // downstream stimulus, called once per line cycle before the rising edge
  std::function<void(uint64_t cycle, uint64_t& rx_data, bool& rx_sd)> rx_source;
  // called once per line cycle after the rising edge, beat is nullptr when
  // m_axis_tvalid was 0
  std::function<void(uint64_t cycle, const AxiBeat* beat, bool rx_slip)> on_line_cycle;
  // upstream and time-of-day stimulus, called once per line cycle before the
  // rising edge, after rx_source; inputs start from the values of the last
  // cycle
  std::function<void(uint64_t cycle, LineInputs& inputs)> us_source;
  // called once per line cycle after the rising edge, with the outputs as
  // sampled at it (a valid/ready transfer took place when both were high)
  std::function<void(const LineOutputs& outputs)> on_line_outputs;
  // called after the rising edge when m_xgem_tvalid was 1 at it (subsystem
  // harness only)
  std::function<void(const XgemStreamBeat& beat)> on_xgem_beat;

  // With the line clock stopped, run_line_cycles(n) still advances time by n
  // line periods.
  void run_line_cycles(uint64_t n);
  void run_pclk_cycles(uint64_t n);
  void run_time_ps(uint64_t ps);

  // APB, blocking; returns true when PSLVERR was set. After 1000 pclk cycles
  // without PREADY the access is dropped, fail() is called and true returned.
  bool apb_write(uint32_t addr, uint32_t data, uint8_t strb = 0xF);
  bool apb_read(uint32_t addr, uint32_t& data);
  // non-blocking access for reset-in-mid-access tests
  void apb_start(bool write, uint32_t addr, uint32_t data, uint8_t strb = 0xF);
  bool apb_busy() const;
  bool apb_last_error() const;
  uint32_t apb_last_rdata() const;
  // true when the last access was dropped by set_apb_reset() or the timeout
  bool apb_last_abandoned() const;
  // pclk cycles from the setup phase to the completing edge of the last access
  uint64_t apb_last_cycles() const;

  // A reset pin changes at once, between clock edges. Asserting the APB
  // reset abandons an access in flight, as the bus master is reset with it.
  void set_line_reset(bool asserted);  // rst_line_n low when asserted
  void set_apb_reset(bool asserted);   // presetn low when asserted
  // A stopped clock holds low. On restart the first rising edge comes half a
  // period later.
  void set_line_clock_running(bool running);
  bool line_reset() const;
  bool apb_reset() const;
  bool line_clock_running() const;

  bool irq() const;
  uint64_t line_cycle() const;
  uint64_t pclk_cycle() const;
  uint64_t time_ps() const;
  uint64_t line_period_ps() const;
  uint64_t pclk_period_ps() const;

  // An assertion failure in the RTL ends the test, unless +assert_nonfatal is
  // given, which records it once and goes on (for triage).
  //
  // The harness checks on every edge, and reports through fail(): the outputs
  // held at 0 during a line reset (m_axis_tvalid, rx_slip, tx_data, tx_en,
  // grant_req_ready, grant_rsp_valid, s_axis_tready, pps, and irq after 3
  // pclk cycles of synchronizer latency), irq low while presetn is low, and
  // assertion failures in the RTL.
  void set_port_checks(bool enabled);

  // Records the failure with the line cycle; the test goes on.
  void fail(const std::string& what);
  // Records the failure and ends the test at once.
  [[noreturn]] void fatal(const std::string& what);
  bool failed() const;
  std::string first_failure() const;
  // Ends the run as failed when line_cycle() or the equivalent elapsed time
  // exceeds this count (default 20 million).
  void set_watchdog(uint64_t line_cycles);

  // plusarg lookup: +name=value, returns fallback when absent
  uint64_t plusarg(const std::string& name, uint64_t fallback) const;
  bool has_plusarg(const std::string& name) const;

  // deterministic random numbers derived from the seed, for the tests
  uint64_t random();
  uint64_t random_below(uint64_t bound);

 private:
  std::unique_ptr<HarnessCore> core_;
};

// A downstream line of valid frames: PSync, SFC and PON-ID with correct HEC,
// and 627 scrambled RS(248,216) codewords of random data. Words come out
// W bits at a time, bit W-1 first, after bit_offset random bits.
class LineFrameSource {
 public:
  static constexpr unsigned kFrameBytes = 155520;
  static constexpr unsigned kCodewords = 627;
  static constexpr unsigned kDataBytes = 216;
  static constexpr unsigned kCodewordBytes = 248;

  LineFrameSource(int width, uint64_t seed, unsigned bit_offset = 0);
  uint64_t next_word();
  void set_sfc(uint64_t sfc);  // SFC of the next frame started
  void set_ponid(uint64_t ponid);
  // the PSync of the next `frames` frames started is sent inverted
  void break_psync(unsigned frames) { broken_psyncs_ = frames; }
  // three bit errors in the SFC or PON-ID structure of the next frames, so
  // its HEC fails
  void break_sfc(unsigned frames) { broken_sfcs_ = frames; }
  void break_ponid(unsigned frames) { broken_ponids_ = frames; }
  // 20 symbol errors in codeword 5 of the next frames
  void break_codeword(unsigned frames) { broken_codewords_ = frames; }
  uint64_t frames_started() const { return frames_started_; }
  uint64_t words() const { return words_; }
  unsigned words_per_frame() const { return kFrameBytes * 8 / width_; }
  // SFC of the frame being sent
  uint64_t current_sfc() const { return current_sfc_; }
  uint64_t ponid() const { return ponid_; }

  static uint64_t hec_structure(uint64_t field);  // unmasked 64-bit structure
  static void rs_encode(const uint8_t* data, uint8_t* parity);

 private:
  void build_frame();

  int width_;
  uint64_t rng_state_;
  unsigned prefix_bits_;
  uint64_t next_sfc_ = 0;
  uint64_t current_sfc_ = 0;
  uint64_t ponid_ = 0x5A5A5A5A5A5ULL;
  unsigned broken_psyncs_ = 0;
  unsigned broken_sfcs_ = 0;
  unsigned broken_ponids_ = 0;
  unsigned broken_codewords_ = 0;
  uint64_t frames_started_ = 0;
  uint64_t words_ = 0;
  uint64_t bit_position_ = 0;
  std::vector<uint8_t> frame_;
};

// Test registry. A test body receives `Harness& h`. main() runs the test named
// by +test=NAME and prints "PASS <name>" or "FAIL <name>: <first failure>",
// exiting 0 or 1.
using HarnessTestFn = void (*)(Harness&);
bool harness_register_test(const char* name, HarnessTestFn fn);

#define HBL_TEST(name)                                                   \
  static void hbl_test_##name(Harness& h);                               \
  [[maybe_unused]] static const bool hbl_test_registered_##name =        \
      harness_register_test(#name, &hbl_test_##name);                    \
  static void hbl_test_##name(Harness& h)

#endif
