#include "harness.h"

#include <algorithm>
#include <cstdio>
#include <cstring>
#include <limits>
#include <map>
#include <random>
#include <stdexcept>
#include <type_traits>

#include "Vtb_top.h"
#include "cover_points.h"
#include "verilated.h"
#if VM_COVERAGE
#include "verilated_cov.h"
#endif
#ifdef HBL_TRACE
#include "verilated_fst_c.h"
#endif

namespace {

constexpr uint64_t kNever = std::numeric_limits<uint64_t>::max();
constexpr uint64_t kApbTimeoutCycles = 1000;
constexpr uint64_t kIrqResetGraceCycles = 3;
constexpr uint64_t kPowerOnCycles = 16;
constexpr uint64_t kPreResetCycles = 4;

// thrown by fatal() and caught by main()
struct TestStop {};

// kept outside the harness, for a failure while it is being built
std::string first_failure_seen;

std::map<std::string, HarnessTestFn>& test_registry() {
  static std::map<std::string, HarnessTestFn> tests;
  return tests;
}

template <typename T>
void zero_port(T& port) {
  std::memset(&port, 0, sizeof(port));
}

uint64_t width_mask() { return HBL_W == 64 ? ~0ULL : ((1ULL << HBL_W) - 1); }

#ifdef HBL_ONU
constexpr uint32_t kPaddrMask = 0x1FFF;
// hbl_sdu_tuser_t: occupancy and fragment-start flags, 24-bit occupancy,
// 16-bit Port-ID, 14-bit length, SDU end
constexpr unsigned kSduTuserBits = 57;
#else
constexpr uint32_t kPaddrMask = 0xFFF;
#endif

// wide ports are VlWide arrays of 32-bit words, narrow ones plain integers
template <typename T>
void put_words(T& port, const std::array<uint32_t, 4>& words, unsigned bits) {
  if constexpr (std::is_integral_v<T>) {
    uint64_t value = words[0] | (uint64_t(words[1]) << 32);
    if (bits < 64) value &= (1ULL << bits) - 1;
    port = static_cast<T>(value);
  } else {
    const unsigned count = (bits + 31) / 32;
    for (unsigned i = 0; i < count; ++i) {
      uint32_t word = words[i];
      if (i == count - 1 && bits % 32) word &= (1U << (bits % 32)) - 1;
      port[i] = word;
    }
  }
}

#ifdef HBL_ONU
template <typename T>
std::array<uint32_t, 4> get_words(const T& port, unsigned bits) {
  std::array<uint32_t, 4> words{};
  if constexpr (std::is_integral_v<T>) {
    const uint64_t value = static_cast<uint64_t>(port);
    words[0] = uint32_t(value);
    words[1] = uint32_t(value >> 32);
  } else {
    for (unsigned i = 0; i < (bits + 31) / 32; ++i) words[i] = port[i];
  }
  return words;
}
#endif

}  // namespace

bool harness_register_test(const char* name, HarnessTestFn fn) {
  test_registry()[name] = fn;
  return true;
}

class HarnessCore {
 public:
  enum class ApbPhase { kIdle, kSetup, kAccess };

  Harness* owner = nullptr;
  std::unique_ptr<VerilatedContext> context;
  std::unique_ptr<Vtb_top> top;
#ifdef HBL_TRACE
  std::unique_ptr<VerilatedFstC> trace;
#endif
  std::vector<std::string> args;
  uint64_t seed = 1;
  std::string test;
  std::mt19937_64 rng;

  uint64_t line_period = 0;
  uint64_t pclk_period = 0;
  uint64_t now = 0;
  uint64_t line_next = 0;
  uint64_t pclk_next = 0;
  bool line_level = false;
  bool pclk_level = false;
  bool line_running = true;
  uint64_t line_cycles = 0;
  uint64_t pclk_cycles = 0;

  bool line_reset = false;
  bool apb_reset = false;
  uint64_t line_reset_pclk = 0;

  ApbPhase apb_phase = ApbPhase::kIdle;
  uint64_t apb_start_pclk = 0;
  bool apb_error = false;
  bool apb_abandoned = false;
  uint32_t apb_rdata = 0;
  uint64_t apb_cycles = 0;

  bool port_checks = false;
  bool assertions_fatal = true;
  std::map<std::string, uint64_t> check_counts;
  std::string first_failure;
  uint64_t failures = 0;
  uint64_t watchdog = 20'000'000;

  void eval() {
    top->eval();
#ifdef HBL_TRACE
    if (trace) trace->dump(now);
#endif
    if (context->gotError()) {
      context->gotError(false);
      context->gotFinish(false);
      const std::string what = "assertion or $error in the RTL at " + std::to_string(now) + " ps";
      if (!assertions_fatal) {
        check("RTL assertion", false, "first at " + std::to_string(now) + " ps");
        return;
      }
      owner->fatal(what + " (simulator message above)");
    }
  }

  uint64_t line_high() const { return line_period / 2; }
  uint64_t line_low() const { return line_period - line_period / 2; }
  uint64_t pclk_high() const { return pclk_period / 2; }
  uint64_t pclk_low() const { return pclk_period - pclk_period / 2; }

  void check(const std::string& name, bool ok, const std::string& detail) {
    if (ok) return;
    if (check_counts[name]++ == 0) owner->fail(name + ": " + detail);
  }

  void check_ports() {
    if (!port_checks) return;
    if (line_reset) {
      check("line reset outputs", top->m_axis_tvalid == 0 && top->rx_slip == 0,
            "m_axis_tvalid or rx_slip high during line reset");
#ifdef HBL_ONU
      check("line reset xgem", top->m_xgem_tvalid == 0, "m_xgem_tvalid high during line reset");
#endif
      check("line reset upstream", top->tx_data == 0 && top->tx_en == 0 &&
                                       top->grant_req_ready == 0 && top->grant_rsp_valid == 0 &&
                                       top->s_axis_tready == 0 && top->pps == 0,
            "an upstream output or pps high during line reset");
      if (pclk_cycles >= line_reset_pclk + kIrqResetGraceCycles)
        check("line reset irq", top->irq == 0, "irq high during line reset");
    }
    if (apb_reset) check("apb reset irq", top->irq == 0, "irq high while presetn is low");
  }

  AxiBeat sample_beat() const {
    AxiBeat beat{};
    beat.cycle = line_cycles;
    beat.data = static_cast<uint64_t>(top->m_axis_tdata) & width_mask();
    beat.last = top->m_axis_tlast;
    // hbl_ds_tuser_t from the least significant field up
    const uint64_t low = static_cast<uint64_t>(top->m_axis_tuser[0]) |
                         (static_cast<uint64_t>(top->m_axis_tuser[1]) << 32);
    const uint64_t high = top->m_axis_tuser[2];
    beat.sof = low & 1;
    beat.truncated = (low >> 1) & 1;
    beat.uncorrectable = (low >> 2) & 1;
    beat.corrected = (low >> 3) & 0x1F;
    beat.cw_index = (low >> 8) & 0x3FF;
    beat.sfc = ((low >> 18) | (high << 46)) & ((1ULL << 51) - 1);
    return beat;
  }

  LineInputs us_inputs;

  void apply_us_inputs() {
    constexpr unsigned kLanes = 2 * HBL_W / 32;
    top->tx_strobe = us_inputs.tx_strobe;
    top->grant_req_valid = us_inputs.grant_req_valid;
    put_words(top->grant_req, us_inputs.grant_req, 111);
    top->s_axis_tvalid = us_inputs.s_axis_tvalid;
    put_words(top->s_axis_tdata, us_inputs.s_axis_tdata, 2 * HBL_W);
    top->s_axis_tkeep = us_inputs.s_axis_tkeep & ((1U << kLanes) - 1);
    top->s_axis_tlast = us_inputs.s_axis_tlast;
#ifdef HBL_ONU
    top->sdu_req_ready = us_inputs.sdu_req_ready;
    top->s_sdu_tvalid = us_inputs.s_sdu_tvalid;
    put_words(top->s_sdu_tdata, us_inputs.s_sdu_tdata, 2 * HBL_W);
    top->s_sdu_tkeep = us_inputs.s_sdu_tkeep & ((1U << (2 * HBL_W / 8)) - 1);
    top->s_sdu_tlast = us_inputs.s_sdu_tlast;
    put_words(top->s_sdu_tuser, {us_inputs.s_sdu_tuser[0], us_inputs.s_sdu_tuser[1], 0, 0}, kSduTuserBits);
    top->dying_gasp = us_inputs.dying_gasp;
#endif
  }

  LineOutputs sample_outputs() const {
    LineOutputs out;
    out.cycle = line_cycles;
    out.tx_data = static_cast<uint64_t>(top->tx_data) & width_mask();
    out.tx_en = static_cast<uint64_t>(top->tx_en) & width_mask();
    out.grant_req_ready = top->grant_req_ready;
    out.grant_rsp_valid = top->grant_rsp_valid;
    out.grant_rsp = top->grant_rsp;
    out.s_axis_tready = top->s_axis_tready;
    out.pps = top->pps;
    out.tod_sec = top->tod_sec;
    out.tod_ns = top->tod_ns;
    out.line_active = top->line_active;
#ifdef HBL_ONU
    out.link.grant_valid = top->link_grant_valid;
    out.link.grant_ready = top->link_grant_ready;
    out.link.grant = get_words(top->link_grant, 111);
    out.link.rsp_valid = top->link_rsp_valid;
    out.link.rsp = top->link_rsp;
    out.link.us_tvalid = top->link_us_tvalid;
    out.link.us_tready = top->link_us_tready;
    out.link.us_tdata = get_words(top->link_us_tdata, 2 * HBL_W);
    out.link.us_tkeep = top->link_us_tkeep;
    out.link.us_tlast = top->link_us_tlast;
    out.link.sdu_req_valid = top->sdu_req_valid;
    out.link.sdu_req = top->sdu_req;
    out.link.s_sdu_tready = top->s_sdu_tready;
#endif
    out.inputs = us_inputs;
    return out;
  }

  void line_rise() {
    const bool valid = top->m_axis_tvalid;
    const AxiBeat beat = valid ? sample_beat() : AxiBeat{};
    const bool slip = top->rx_slip;
#ifdef HBL_ONU
    const bool xgem_valid = top->m_xgem_tvalid;
    XgemStreamBeat xgem{};
    if (xgem_valid) {
      xgem.cycle = line_cycles;
      xgem.data = static_cast<uint64_t>(top->m_xgem_tdata) & width_mask();
      xgem.keep = top->m_xgem_tkeep;
      xgem.last = top->m_xgem_tlast;
      for (unsigned i = 0; i < 4; ++i) xgem.user[i] = top->m_xgem_tuser[i];
    }
#endif

    uint64_t data = 0;
    bool signal = false;
    if (owner->rx_source) owner->rx_source(line_cycles, data, signal);
    top->rx_data = data & width_mask();
    top->rx_sd = signal;
    if (owner->us_source) owner->us_source(line_cycles, us_inputs);
    apply_us_inputs();
    eval();
    const LineOutputs outputs = sample_outputs();
    top->clk_line = 1;
    line_level = true;
    eval();
    check_ports();

    const uint64_t cycle = line_cycles++;
    if (owner->on_line_cycle) owner->on_line_cycle(cycle, valid ? &beat : nullptr, slip);
    if (owner->on_line_outputs) owner->on_line_outputs(outputs);
#ifdef HBL_ONU
    if (xgem_valid && owner->on_xgem_beat) owner->on_xgem_beat(xgem);
#endif
  }

  void line_fall() {
    top->clk_line = 0;
    line_level = false;
    eval();
  }

  void apb_idle_bus() {
    top->psel = 0;
    top->penable = 0;
  }

  void pclk_rise() {
    const bool ready = top->pready;
    const bool error = top->pslverr;
    const uint32_t rdata = top->prdata;

    top->pclk = 1;
    pclk_level = true;
    eval();
    pclk_cycles++;

    bool bus_changed = false;
    switch (apb_phase) {
      case ApbPhase::kSetup:
        top->penable = 1;
        apb_phase = ApbPhase::kAccess;
        bus_changed = true;
        break;
      case ApbPhase::kAccess:
        if (ready) {
          apb_error = error;
          apb_rdata = rdata;
          apb_cycles = pclk_cycles - apb_start_pclk;
          apb_idle_bus();
          apb_phase = ApbPhase::kIdle;
          bus_changed = true;
        }
        break;
      case ApbPhase::kIdle:
        break;
    }
    // An evaluation with no input changed since the last one leaves the
    // model as it is, so the bus outputs are evaluated only when they moved.
    if (bus_changed) eval();
    check_ports();
  }

  void pclk_fall() {
    top->pclk = 0;
    pclk_level = false;
    eval();
  }

  uint64_t line_edge_time() const {
    if (!line_running && !line_level) return kNever;
    return line_next;
  }

  void step() {
    const uint64_t line_time = line_edge_time();
    const uint64_t next = std::min(line_time, pclk_next);
    now = next;
    context->time(now);
    if (line_time == next) {
      if (line_level) {
        line_fall();
        line_next = now + line_low();
      } else {
        line_rise();
        line_next = now + line_high();
      }
    } else {
      if (pclk_level) {
        pclk_fall();
        pclk_next = now + pclk_low();
      } else {
        pclk_rise();
        pclk_next = now + pclk_high();
      }
    }
    if (line_cycles > watchdog || now / line_period > watchdog)
      owner->fatal("watchdog expired after " + std::to_string(watchdog) + " line cycles");
  }

  void abandon_apb() {
    apb_idle_bus();
    apb_phase = ApbPhase::kIdle;
    apb_error = true;
    apb_abandoned = true;
    apb_cycles = pclk_cycles - apb_start_pclk;
  }
};

Harness::Harness(int argc, char** argv) : core_(std::make_unique<HarnessCore>()) {
  HarnessCore& c = *core_;
  c.owner = this;
  for (int i = 1; i < argc; i++) c.args.emplace_back(argv[i]);
  c.seed = plusarg("seed", 1);
  for (const std::string& arg : c.args)
    if (arg.rfind("+test=", 0) == 0) c.test = arg.substr(6);
  c.rng.seed(c.seed * 0x9E3779B97F4A7C15ULL + 0x1234567ULL);
  c.line_period = plusarg("line_period_ps", HBL_W == 64 ? 6430 : 3215);
  c.pclk_period = plusarg("pclk_period_ps", 10000);
  if (c.line_period < 2 || c.pclk_period < 2) throw std::runtime_error("clock period too short");

  c.context = std::make_unique<VerilatedContext>();
  c.context->randReset(2);
  c.context->randSeed(static_cast<int>(c.seed % 0x7FFFFFFF) + 1);
  c.context->fatalOnError(false);
  c.context->commandArgs(argc, argv);
  c.assertions_fatal = !has_plusarg("assert_nonfatal");
  c.top = std::make_unique<Vtb_top>(c.context.get(), "tb_top");
#ifdef HBL_TRACE
  if (has_plusarg("trace")) {
    c.context->traceEverOn(true);
    c.trace = std::make_unique<VerilatedFstC>();
    c.top->trace(c.trace.get(), 99);
    std::string path = "harness.fst";
    for (const std::string& arg : c.args)
      if (arg.rfind("+trace=", 0) == 0) path = arg.substr(7);
    c.trace->open(path.c_str());
  }
#endif

  // every input to a known value, both resets released for the first eval
  Vtb_top& top = *c.top;
  top.clk_line = 0;
  top.pclk = 0;
  top.rst_line_n = 1;
  top.presetn = 1;
  zero_port(top.rx_data);
  top.rx_sd = 0;
  top.tx_strobe = 0;
  top.grant_req_valid = 0;
  zero_port(top.grant_req);
  top.s_axis_tvalid = 0;
  zero_port(top.s_axis_tdata);
  zero_port(top.s_axis_tkeep);
  top.s_axis_tlast = 0;
#ifdef HBL_ONU
  top.sdu_req_ready = 0;
  top.s_sdu_tvalid = 0;
  zero_port(top.s_sdu_tdata);
  top.s_sdu_tkeep = 0;
  top.s_sdu_tlast = 0;
  zero_port(top.s_sdu_tuser);
  top.dying_gasp = 0;
#endif
  top.paddr = 0;
  top.psel = 0;
  top.penable = 0;
  top.pwrite = 0;
  top.pwdata = 0;
  top.pstrb = 0;
  top.pprot = 0;
  c.eval();

  // random phases, so the clocks meet differently for every seed
  c.line_next = 1 + random_below(c.line_period);
  c.pclk_next = 1 + random_below(c.pclk_period);

  // Every flop starts at a random value, and a reset that is low from time
  // zero gives no edge, so a reset synchronizer that happens to start low
  // would never clear the flops it drives. As before a real power-on, the
  // clocks run a few cycles with both resets released and the assertions
  // off, and the reset is then asserted with its edge.
  c.context->assertOn(false);
  run_line_cycles(kPreResetCycles);
  run_pclk_cycles(kPreResetCycles);

  // power-on reset
  set_line_reset(true);
  set_apb_reset(true);
  c.context->assertOn(true);
  run_line_cycles(plusarg("reset_cycles", kPowerOnCycles));
  run_pclk_cycles(plusarg("reset_cycles", kPowerOnCycles));
  c.port_checks = true;
  set_line_reset(false);
  set_apb_reset(false);
  run_pclk_cycles(kPowerOnCycles);
  run_line_cycles(kPowerOnCycles);
}

Harness::~Harness() {
  if (core_ && core_->top) core_->top->final();
  // a record that cannot be written is missed by the coverage step, which fails
  if (core_) {
    const std::string record = cover::record_path(core_->args);
    if (!record.empty()) cover::write_record(record, core_->test);
  }
#if VM_COVERAGE
  if (core_ && core_->context) core_->context->coveragep()->write();
#endif
#ifdef HBL_TRACE
  if (core_ && core_->trace) core_->trace->close();
#endif
}

uint64_t Harness::seed() const { return core_->seed; }
int Harness::width() const { return HBL_W; }
bool Harness::xgspon() const { return HBL_XGS != 0; }

// defined here, so that the sources that do not name the build's limits
// compile the same in every build and the compiler cache shares them
unsigned Harness::max_grants() const { return HBL_MAX_GRANTS; }
unsigned Harness::max_eqd_frames() const { return HBL_MAX_EQD_FRAMES; }
unsigned Harness::profiles() const { return HBL_PROFILES; }
unsigned Harness::max_psync_dist() const { return HBL_MAX_PSYNC_DIST; }

std::string Harness::test_name() const { return core_->test; }

void Harness::run_line_cycles(uint64_t n) {
  HarnessCore& c = *core_;
  if (!c.line_running) {
    run_time_ps(n * c.line_period);
    return;
  }
  const uint64_t end = c.line_cycles + n;
  while (c.line_cycles < end) {
    c.step();
    if (!c.line_running) {
      // the clock was stopped from a callback, so finish the span in time
      run_time_ps((end - c.line_cycles) * c.line_period);
      return;
    }
  }
}

void Harness::run_pclk_cycles(uint64_t n) {
  HarnessCore& c = *core_;
  const uint64_t end = c.pclk_cycles + n;
  while (c.pclk_cycles < end) c.step();
}

void Harness::run_time_ps(uint64_t ps) {
  HarnessCore& c = *core_;
  const uint64_t end = c.now + ps;
  while (std::min(c.line_edge_time(), c.pclk_next) <= end) c.step();
  c.now = end;
  c.context->time(end);
}

bool Harness::apb_write(uint32_t addr, uint32_t data, uint8_t strb) {
  apb_start(true, addr, data, strb);
  while (apb_busy()) {
    if (core_->pclk_cycles - core_->apb_start_pclk > kApbTimeoutCycles) {
      core_->abandon_apb();
      char text[96];
      std::snprintf(text, sizeof(text), "APB write to 0x%03X got no PREADY in 1000 pclk cycles",
                    addr);
      fail(text);
      return true;
    }
    core_->step();
  }
  return core_->apb_error;
}

bool Harness::apb_read(uint32_t addr, uint32_t& data) {
  apb_start(false, addr, 0, 0);
  while (apb_busy()) {
    if (core_->pclk_cycles - core_->apb_start_pclk > kApbTimeoutCycles) {
      core_->abandon_apb();
      char text[96];
      std::snprintf(text, sizeof(text), "APB read of 0x%03X got no PREADY in 1000 pclk cycles",
                    addr);
      fail(text);
      data = 0;
      return true;
    }
    core_->step();
  }
  data = core_->apb_rdata;
  return core_->apb_error;
}

void Harness::apb_start(bool write, uint32_t addr, uint32_t data, uint8_t strb) {
  HarnessCore& c = *core_;
  if (c.apb_phase != HarnessCore::ApbPhase::kIdle) fatal("apb_start while an access is in flight");
  c.top->paddr = addr & kPaddrMask;
  c.top->pwrite = write;
  c.top->pwdata = write ? data : static_cast<uint32_t>(random());
  c.top->pstrb = write ? (strb & 0xF) : 0;
  c.top->pprot = random_below(8);
  c.top->psel = 1;
  c.top->penable = 0;
  c.apb_phase = HarnessCore::ApbPhase::kSetup;
  c.apb_start_pclk = c.pclk_cycles;
  c.apb_error = false;
  c.apb_abandoned = false;
  c.apb_rdata = 0;
  c.eval();
}

bool Harness::apb_busy() const { return core_->apb_phase != HarnessCore::ApbPhase::kIdle; }
bool Harness::apb_last_error() const { return core_->apb_error; }
uint32_t Harness::apb_last_rdata() const { return core_->apb_rdata; }
bool Harness::apb_last_abandoned() const { return core_->apb_abandoned; }
uint64_t Harness::apb_last_cycles() const { return core_->apb_cycles; }

void Harness::set_line_reset(bool asserted) {
  HarnessCore& c = *core_;
  if (asserted && !c.line_reset) c.line_reset_pclk = c.pclk_cycles;
  c.line_reset = asserted;
  c.top->rst_line_n = !asserted;
  c.eval();
  c.check_ports();
}

void Harness::set_apb_reset(bool asserted) {
  HarnessCore& c = *core_;
  c.apb_reset = asserted;
  if (asserted && apb_busy()) c.abandon_apb();
  c.top->presetn = !asserted;
  c.eval();
  c.check_ports();
}

void Harness::set_line_clock_running(bool running) {
  HarnessCore& c = *core_;
  if (running && !c.line_running && !c.line_level) c.line_next = c.now + c.line_low();
  c.line_running = running;
}

bool Harness::line_reset() const { return core_->line_reset; }
bool Harness::apb_reset() const { return core_->apb_reset; }
bool Harness::line_clock_running() const { return core_->line_running; }
bool Harness::irq() const { return core_->top->irq; }
uint64_t Harness::line_cycle() const { return core_->line_cycles; }
uint64_t Harness::pclk_cycle() const { return core_->pclk_cycles; }
uint64_t Harness::time_ps() const { return core_->now; }
uint64_t Harness::line_period_ps() const { return core_->line_period; }
uint64_t Harness::pclk_period_ps() const { return core_->pclk_period; }
void Harness::set_port_checks(bool enabled) { core_->port_checks = enabled; }

void Harness::fail(const std::string& what) {
  HarnessCore& c = *core_;
  const std::string text = "line cycle " + std::to_string(c.line_cycles) + ", pclk cycle " +
                           std::to_string(c.pclk_cycles) + ": " + what;
  if (c.failures++ == 0) c.first_failure = text;
  if (first_failure_seen.empty()) first_failure_seen = text;
  if (c.failures <= 20) std::fprintf(stderr, "error: %s\n", text.c_str());
}

void Harness::fatal(const std::string& what) {
  fail(what);
  throw TestStop{};
}

bool Harness::failed() const { return core_->failures != 0; }
std::string Harness::first_failure() const { return core_->first_failure; }
void Harness::set_watchdog(uint64_t line_cycles) { core_->watchdog = line_cycles; }

uint64_t Harness::plusarg(const std::string& name, uint64_t fallback) const {
  const std::string prefix = "+" + name + "=";
  for (const std::string& arg : core_->args)
    if (arg.rfind(prefix, 0) == 0) return std::stoull(arg.substr(prefix.size()), nullptr, 0);
  return fallback;
}

bool Harness::has_plusarg(const std::string& name) const {
  const std::string bare = "+" + name;
  for (const std::string& arg : core_->args)
    if (arg == bare || arg.rfind(bare + "=", 0) == 0) return true;
  return false;
}

uint64_t Harness::random() { return core_->rng(); }

uint64_t Harness::random_below(uint64_t bound) { return bound == 0 ? 0 : core_->rng() % bound; }

namespace {

struct GaloisField {
  uint8_t exp[512];
  uint8_t log[256];
  uint8_t generator[33];  // highest degree first, generator[0] = 1
  // symbol times generator[1] to generator[32], eight products to a word with
  // the first in the top byte
  uint64_t products[256][4];

  GaloisField() {
    unsigned value = 1;
    for (unsigned i = 0; i < 255; i++) {
      exp[i] = static_cast<uint8_t>(value);
      log[value] = static_cast<uint8_t>(i);
      value <<= 1;
      if (value & 0x100) value ^= 0x11D;
    }
    for (unsigned i = 255; i < 512; i++) exp[i] = exp[i - 255];
    log[0] = 0;

    // product of (x - a^i) for i = 0 to 31
    uint8_t poly[33] = {1};
    unsigned degree = 0;
    for (unsigned i = 0; i < 32; i++) {
      uint8_t next[33] = {};
      for (unsigned j = 0; j <= degree; j++) {
        next[j] ^= poly[j];
        next[j + 1] ^= multiply(poly[j], exp[i]);
      }
      degree++;
      for (unsigned j = 0; j <= degree; j++) poly[j] = next[j];
    }
    for (unsigned j = 0; j <= 32; j++) generator[j] = poly[j];
    for (unsigned value = 0; value < 256; value++) {
      for (unsigned word = 0; word < 4; word++) {
        uint64_t packed = 0;
        for (unsigned j = 8 * word; j < 8 * word + 8; j++)
          packed = (packed << 8) | multiply(static_cast<uint8_t>(value), generator[j + 1]);
        products[value][word] = packed;
      }
    }
  }

  uint8_t multiply(uint8_t a, uint8_t b) const {
    if (a == 0 || b == 0) return 0;
    return exp[log[a] + log[b]];
  }
};

const GaloisField& galois_field() {
  static const GaloisField field;
  return field;
}

constexpr uint64_t kPsync = 0xC5E51840FD59BB49ULL;
constexpr uint64_t kPsbdMask = 0x0F0F0F0F0F0F0F0FULL;
constexpr uint64_t kField51 = (1ULL << 51) - 1;

uint64_t splitmix(uint64_t& state) {
  uint64_t z = (state += 0x9E3779B97F4A7C15ULL);
  z = (z ^ (z >> 30)) * 0xBF58476D1CE4E5B9ULL;
  z = (z ^ (z >> 27)) * 0x94D049BB133111EBULL;
  return z ^ (z >> 31);
}

void put_be64(uint8_t* bytes, uint64_t value) {
  for (int i = 0; i < 8; i++) bytes[i] = static_cast<uint8_t>(value >> (56 - 8 * i));
}

uint64_t get_be64(const uint8_t* bytes) {
  uint64_t value = 0;
  for (int i = 0; i < 8; i++) value = (value << 8) | bytes[i];
  return value;
}

// 56 bits from bit `position` on, MSB first, left aligned
uint64_t bits_at(const uint8_t* bytes, uint64_t position) {
  return get_be64(bytes + position / 8) << (position % 8);
}

}  // namespace

LineFrameSource::LineFrameSource(int width, uint64_t seed, unsigned bit_offset)
    : width_(width), rng_state_(seed ^ 0xA5A5F00DULL), prefix_bits_(bit_offset) {
  next_sfc_ = splitmix(rng_state_) & kField51;
}

void LineFrameSource::set_sfc(uint64_t sfc) { next_sfc_ = sfc & kField51; }
void LineFrameSource::set_ponid(uint64_t ponid) { ponid_ = ponid & kField51; }

uint64_t LineFrameSource::hec_structure(uint64_t field) {
  field &= kField51;
  uint32_t remainder = 0;
  for (int i = 50; i >= 0; i--) {
    const uint32_t feedback = ((field >> i) & 1) ^ ((remainder >> 11) & 1);
    remainder = (remainder << 1) & 0xFFF;
    if (feedback) remainder ^= 0x539;
  }
  uint64_t structure = (field << 13) | (static_cast<uint64_t>(remainder) << 1);
  structure |= static_cast<uint64_t>(__builtin_popcountll(structure) & 1);
  return structure;
}

void LineFrameSource::rs_encode(const uint8_t* data, uint8_t* parity) {
  const GaloisField& gf = galois_field();
  // the 32 remainder symbols in four words, the first in the top byte
  uint64_t r0 = 0, r1 = 0, r2 = 0, r3 = 0;
  for (unsigned i = 0; i < kDataBytes; i++) {
    const uint64_t* row = gf.products[data[i] ^ static_cast<unsigned>(r0 >> 56)];
    r0 = ((r0 << 8) | (r1 >> 56)) ^ row[0];
    r1 = ((r1 << 8) | (r2 >> 56)) ^ row[1];
    r2 = ((r2 << 8) | (r3 >> 56)) ^ row[2];
    r3 = (r3 << 8) ^ row[3];
  }
  put_be64(parity, r0);
  put_be64(parity + 8, r1);
  put_be64(parity + 16, r2);
  put_be64(parity + 24, r3);
}

void LineFrameSource::build_frame() {
  // eight spare bytes, so that 64-bit reads may run past the last bit
  frame_.assign(kFrameBytes + 8, 0);
  current_sfc_ = next_sfc_;
  next_sfc_ = (next_sfc_ + 1) & kField51;
  uint64_t psync = kPsync;
  if (broken_psyncs_ > 0) {
    psync = ~psync;
    broken_psyncs_--;
  }
  put_be64(&frame_[0], psync);
  const uint64_t three_errors = (1ULL << 60) | (1ULL << 33) | (1ULL << 7);
  uint64_t sfc_structure = hec_structure(current_sfc_);
  if (broken_sfcs_ > 0) {
    sfc_structure ^= three_errors;
    broken_sfcs_--;
  }
  uint64_t ponid_structure = hec_structure(ponid_);
  if (broken_ponids_ > 0) {
    ponid_structure ^= three_errors;
    broken_ponids_--;
  }
  put_be64(&frame_[8], sfc_structure ^ kPsbdMask);
  put_be64(&frame_[16], ponid_structure ^ kPsbdMask);

  for (unsigned cw = 0; cw < kCodewords; cw++) {
    uint8_t* codeword = &frame_[24 + cw * kCodewordBytes];
    for (unsigned i = 0; i < kDataBytes; i += 8) {
      const uint64_t random = splitmix(rng_state_);
      for (unsigned b = 0; b < 8; b++) codeword[i + b] = static_cast<uint8_t>(random >> (8 * b));
    }
    rs_encode(codeword, codeword + kDataBytes);
  }
  if (broken_codewords_ > 0) {
    uint8_t* codeword = &frame_[24 + 5 * kCodewordBytes];
    for (unsigned i = 0; i < 20; i++) codeword[i * 12] ^= static_cast<uint8_t>(1 + i);
    broken_codewords_--;
  }

  // x^58 + x^39 + 1 keystream, preset with SFC bit 50 down to 0 and seven
  // ones. Every bit reaches back 39 bits at the least, so it is built 32 bits
  // at a time.
  const unsigned bits = (kFrameBytes - 24) * 8;
  std::vector<uint8_t> key(bits / 8 + 8, 0);
  put_be64(key.data(), (current_sfc_ << 13) | (0x7FULL << 6));
  for (unsigned n = 58; n < bits; n += 32) {
    const uint64_t value = (bits_at(key.data(), n - 39) ^ bits_at(key.data(), n - 58)) >> 32;
    uint8_t* at = &key[n / 8];
    put_be64(at, get_be64(at) | ((value << 32) >> (n % 8)));
  }
  for (unsigned i = 0; i < bits / 8; i++) frame_[24 + i] ^= key[i];
  frames_started_++;
}

uint64_t LineFrameSource::next_word() {
  const uint64_t frame_bits = static_cast<uint64_t>(kFrameBytes) * 8;
  uint64_t word = 0;
  unsigned needed = static_cast<unsigned>(width_);
  while (needed > 0) {
    if (prefix_bits_ > 0) {
      word = (word << 1) | (splitmix(rng_state_) & 1);
      prefix_bits_--;
      needed--;
      continue;
    }
    if (bit_position_ == 0) build_frame();
    const uint64_t left_in_frame = frame_bits - bit_position_;
    const auto count = static_cast<unsigned>(std::min<uint64_t>({needed, 56, left_in_frame}));
    const uint64_t chunk = bits_at(frame_.data(), bit_position_) >> (64 - count);
    word = (word << count) | chunk;
    needed -= count;
    bit_position_ += count;
    if (bit_position_ == frame_bits) bit_position_ = 0;
  }
  words_++;
  return word;
}

int main(int argc, char** argv) {
  std::string name;
  for (int i = 1; i < argc; i++)
    if (std::strncmp(argv[i], "+test=", 6) == 0) name = argv[i] + 6;

  const auto found = test_registry().find(name);
  if (found == test_registry().end()) {
    std::printf("FAIL %s: no such test; known tests:", name.c_str());
    for (const auto& entry : test_registry()) std::printf(" %s", entry.first.c_str());
    std::printf("\n");
    return 1;
  }

  std::unique_ptr<Harness> harness;
  try {
    harness = std::make_unique<Harness>(argc, argv);
    found->second(*harness);
  } catch (const TestStop&) {
  } catch (const std::exception& error) {
    if (harness) harness->fail(std::string("exception: ") + error.what());
    else {
      std::printf("FAIL %s: %s\n", name.c_str(), error.what());
      return 1;
    }
  }
  if (!harness) {
    std::printf("FAIL %s: at start, %s\n", name.c_str(), first_failure_seen.c_str());
    return 1;
  }
  const uint64_t seed = harness->seed();
  const bool failed = harness->failed();
  const std::string first = harness->first_failure();
  if (failed) {
    std::printf("FAIL %s: %s (seed %llu)\n", name.c_str(), first.c_str(),
                static_cast<unsigned long long>(seed));
    std::fflush(stdout);
    harness.reset();
    return 1;
  }
  std::printf("PASS %s (seed %llu, %llu line cycles)\n", name.c_str(),
              static_cast<unsigned long long>(seed),
              static_cast<unsigned long long>(harness->line_cycle()));
  harness.reset();
  return 0;
}
