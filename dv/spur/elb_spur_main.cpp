// Spur run of the compiled top level, without a scoreboard

#include <chrono>
#include <cinttypes>
#include <cmath>
#include <cstdarg>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <memory>
#include <string>
#include <utility>
#include <vector>

#include "Vdut.h"
#include "elb_spur_conv.h"
#include "elb_tiadc_regs.h"
#include "verilated.h"

// The model is built for a thread count, and its context must offer exactly as many
#ifndef ELB_SPUR_THREADS
#define ELB_SPUR_THREADS 1
#endif

namespace {

using elb_spur::Beat;
using elb_spur::Converter;
using elb_spur::kLanes;
using elb_spur::kRecordBeats;
using elb_spur::kSubadcs;

// Clock periods in femtoseconds: 80 MHz and 96 MHz
constexpr uint64_t kAdcPeriod = 12500000;
constexpr uint64_t kSysPeriod = 10416667;
constexpr uint64_t kApbTimeout = 100000;
constexpr int kSampleBits = 12;
constexpr int kOutBits = 16;
constexpr double kSampleRate = 1.28e9;

// Coefficient errors in ppm of gain and ppm of the aggregate period, the loop model's units
constexpr double kGainOne = ELB_GAIN_ONE;
constexpr double kPpm = kGainOne / 1e6;

// Frames of 8 blocks of 32 beats
constexpr unsigned kBlockLen = 32;
constexpr unsigned kBlocks = 8;
constexpr uint64_t kRecordSkip = 256;

const char* const kTypeNames[3] = {"offset", "gain", "skew"};

struct Options {
  std::string variant = "gos";
  uint64_t seed = 1;
  uint64_t samples = 1ull << 28;
  uint64_t poll_beats = 2048;
  std::string dump = "spur_dump.txt";
  double gain = 0.03;
  double offset = 48.0;
  double skew = 0.01;
  bool loops = true;
  uint64_t progress_beats = 0;
  uint64_t step_at = 0;
  int step_sub = 2;
  double step_gain = 0.005;
  double step_skew = 0.003;
  std::string trace;
  uint64_t checkpoint = 0;
  std::string checkpoint_dump;
  int records = 16;
  std::vector<std::pair<uint32_t, uint32_t>> writes;
};

[[noreturn]] void fail(const char* format, ...) {
  va_list args;
  va_start(args, format);
  std::fprintf(stdout, "spur: FAIL: ");
  std::vfprintf(stdout, format, args);
  std::fprintf(stdout, "\n");
  va_end(args);
  std::fflush(stdout);
  std::exit(1);
}

uint64_t parse_count(const char* text) {
  // 2^N or a plain integer
  if (text[0] == '2' && text[1] == '^') return 1ull << std::strtoull(text + 2, nullptr, 10);
  return std::strtoull(text, nullptr, 0);
}

Options parse_options(int argc, char** argv) {
  Options options;
  for (int a = 1; a < argc; a++) {
    const std::string arg = argv[a];
    auto value = [&](const char* name) -> const char* {
      if (a + 1 >= argc) fail("option %s needs a value", name);
      return argv[++a];
    };
    if (arg == "--variant") {
      options.variant = value("--variant");
    } else if (arg == "--seed") {
      options.seed = parse_count(value("--seed"));
    } else if (arg == "--samples") {
      options.samples = parse_count(value("--samples"));
    } else if (arg == "--poll-beats") {
      options.poll_beats = parse_count(value("--poll-beats"));
    } else if (arg == "--dump") {
      options.dump = value("--dump");
    } else if (arg == "--no-dump") {
      options.dump.clear();
    } else if (arg == "--gain") {
      options.gain = std::atof(value("--gain"));
    } else if (arg == "--offset") {
      options.offset = std::atof(value("--offset"));
    } else if (arg == "--skew") {
      options.skew = std::atof(value("--skew"));
    } else if (arg == "--no-loops") {
      options.loops = false;
    } else if (arg == "--progress-beats") {
      options.progress_beats = parse_count(value("--progress-beats"));
    } else if (arg == "--step-at") {
      options.step_at = parse_count(value("--step-at"));
    } else if (arg == "--step-sub") {
      options.step_sub = std::atoi(value("--step-sub"));
    } else if (arg == "--step-gain") {
      options.step_gain = std::atof(value("--step-gain"));
    } else if (arg == "--step-skew") {
      options.step_skew = std::atof(value("--step-skew"));
    } else if (arg == "--trace") {
      options.trace = value("--trace");
    } else if (arg == "--checkpoint") {
      options.checkpoint = parse_count(value("--checkpoint"));
    } else if (arg == "--checkpoint-dump") {
      options.checkpoint_dump = value("--checkpoint-dump");
    } else if (arg == "--records") {
      options.records = std::atoi(value("--records"));
    } else if (arg == "--write") {
      // ADDRESS=VALUE, written after reset before the loops are enabled
      const char* text = value("--write");
      char* end = nullptr;
      const unsigned long address = std::strtoul(text, &end, 0);
      if (*end != '=') fail("--write takes ADDRESS=VALUE, not %s", text);
      const unsigned long data = std::strtoul(end + 1, &end, 0);
      if (*end != '\0' || address > 0xFFF || data > 0xFFFFFFFFul)
        fail("--write takes ADDRESS=VALUE, not %s", text);
      options.writes.emplace_back(static_cast<uint32_t>(address), static_cast<uint32_t>(data));
    } else if (arg.rfind("+verilator+", 0) == 0) {
      continue;
    } else {
      fail("unknown option %s (--variant gos|go, --seed N, --samples N|2^N, --poll-beats N, "
           "--dump FILE, --no-dump, --gain G, --offset LSB, --skew TS, --no-loops, "
           "--progress-beats N, --step-at N|2^N, --step-sub K, --step-gain G, --step-skew TS, "
           "--trace FILE, --checkpoint N|2^N, --checkpoint-dump FILE, --records N, "
           "--write ADDRESS=VALUE)",
           arg.c_str());
    }
  }
  if (options.variant != "gos" && options.variant != "go") fail("variant must be gos or go");
  if (options.poll_beats == 0) fail("--poll-beats must be at least 1");
  if (options.records < 1 || options.records > 64) fail("--records must lie in 1..64");
  if (options.checkpoint) {
    if (options.checkpoint % kLanes || options.checkpoint >= options.samples)
      fail("--checkpoint must be a whole beat before the end of the run");
    if (options.checkpoint_dump.empty() || options.dump.empty())
      fail("--checkpoint needs --checkpoint-dump and a final dump");
    if (options.step_at) fail("--checkpoint and --step-at do not go together");
  }
  if (options.step_at) {
    if (options.step_at % kLanes || options.step_at >= options.samples)
      fail("--step-at must be a whole beat before the end of the run");
    if (options.step_sub < 0 || options.step_sub >= kSubadcs)
      fail("--step-sub must be a sub-converter 0 to %d", kSubadcs - 1);
    if (!options.loops) fail("a step change needs the loops");
  }
  return options;
}

class Bench {
 public:
  Bench(const Options& options, Converter& converter)
      : converter_(converter), context_(new VerilatedContext) {
    context_->threads(ELB_SPUR_THREADS);
    dut_.reset(new Vdut(context_.get()));
    dut_->adc_clk = 0;
    dut_->sys_clk = 0;
    dut_->adc_rst_n = 0;
    dut_->sys_rst_n = 0;
    dut_->apb_psel = 0;
    dut_->apb_penable = 0;
    dut_->apb_pwrite = 0;
    dut_->apb_paddr = 0;
    dut_->apb_pwdata = 0;
    dut_->apb_pstrb = 0;
    dut_->apb_pprot = 0;
    dut_->axis_tready = 1;
    drive_beat(0);
    dut_->eval();

    // Asynchronous clocks: the system clock starts at a seed-dependent phase
    next_adc_ = kAdcPeriod / 2;
    next_sys_ = kSysPeriod / 4 + (options.seed * 7919 % kSysPeriod) / 2;
  }

  ~Bench() { dut_->final(); }

  // One clock event, or two that fall on the same instant
  void advance() {
    const uint64_t now = std::min(next_adc_, next_sys_);
    const bool adc_toggle = next_adc_ == now;
    const bool sys_toggle = next_sys_ == now;
    const bool adc_rise = adc_toggle && !dut_->adc_clk;
    const bool sys_rise = sys_toggle && !dut_->sys_clk;

    // Outputs as they stand at the system edge
    if (sys_rise) sample_system_outputs();

    if (adc_toggle) {
      dut_->adc_clk = !dut_->adc_clk;
      next_adc_ += kAdcPeriod / 2;
    }
    if (sys_toggle) {
      dut_->sys_clk = !dut_->sys_clk;
      sys_half_++;
      next_sys_ += (sys_half_ & 1) ? kSysPeriod / 2 : kSysPeriod - kSysPeriod / 2;
    }
    dut_->eval();

    // The next beat and the next APB phase are driven right after the edge that took the last
    if (adc_rise) {
      if (dut_->adc_rst_n && start_edge_ == kNever) start_edge_ = adc_edges_;
      adc_edges_++;
      drive_beat(adc_edges_);
    }
    if (sys_rise) {
      sys_edges_++;
      drive_apb();
    }
  }

  void run_adc(uint64_t edges) {
    const uint64_t until = adc_edges_ + edges;
    while (adc_edges_ < until) advance();
  }

  // Step change of the converter's mismatch, applied to the beat of sample count samples
  void schedule_step(uint64_t samples, int subconverter, double gain, double skew) {
    if (start_edge_ == kNever) fail("a step change can only be scheduled after reset");
    step_edge_ = start_edge_ + samples / kLanes;
    step_sub_ = subconverter;
    step_gain_ = gain;
    step_skew_ = skew;
  }
  bool stepped() const { return step_edge_ != kNever && adc_edges_ >= step_edge_; }

  void set_resets(bool adc, bool sys) {
    dut_->adc_rst_n = adc;
    dut_->sys_rst_n = sys;
  }

  // Blocking APB4 access with all byte strobes
  uint32_t access(uint32_t address, bool write, uint32_t data, bool& slverr) {
    apb_address_ = address;
    apb_write_ = write;
    apb_wdata_ = data;
    apb_phase_ = ApbPhase::kRequest;
    const uint64_t start = sys_edges_;
    while (apb_phase_ != ApbPhase::kIdle) {
      advance();
      if (sys_edges_ - start > kApbTimeout)
        fail("APB %s of 0x%03X got no pready in %" PRIu64 " cycles", write ? "write" : "read",
             address, kApbTimeout);
    }
    slverr = apb_slverr_;
    return apb_rdata_;
  }

  uint32_t read(uint32_t address) {
    bool slverr = false;
    const uint32_t value = access(address, false, 0, slverr);
    if (slverr) fail("APB read of 0x%03X returned pslverr", address);
    return value;
  }

  void write(uint32_t address, uint32_t data) {
    bool slverr = false;
    access(address, true, data, slverr);
    if (slverr) fail("APB write of 0x%08X to 0x%03X returned pslverr", data, address);
  }

  // Keep beats stream beats starting at stream beat first
  void record_from(uint64_t first, size_t beats) {
    record_first_ = first;
    record_beats_ = beats;
    record_.clear();
    record_.reserve(beats);
  }
  bool record_full() const { return record_.size() == record_beats_; }
  const std::vector<std::array<int16_t, kLanes>>& record() const { return record_; }

  uint64_t adc_edges() const { return adc_edges_; }
  uint64_t start_edge() const { return start_edge_; }
  uint64_t stream_beats() const { return stream_beats_; }
  uint64_t framing_errors() const { return framing_errors_; }
  uint64_t break_marks() const { return break_marks_; }
  uint64_t samples_since_start() const {
    return start_edge_ == kNever ? 0 : (adc_edges_ - start_edge_) * kLanes;
  }
  uint64_t status_lock_edge(int type) const { return status_lock_edge_[type]; }

  static constexpr uint64_t kNever = ~0ull;

 private:
  enum class ApbPhase { kIdle, kRequest, kSetup, kAccess };

  void drive_beat(uint64_t b) {
    Beat beat;
    if (b == step_edge_) converter_.step_change(step_sub_, step_gain_, step_skew_);
    converter_.beat(b, beat);
    for (int word = 0; word < kLanes * kSampleBits / 32; word++) dut_->adc_sample[word] = 0;
    for (int i = 0; i < kLanes; i++) {
      const uint64_t code = static_cast<uint16_t>(beat.code[i]) & ((1u << kSampleBits) - 1);
      const int bit = i * kSampleBits;
      dut_->adc_sample[bit / 32] |= static_cast<uint32_t>(code << (bit % 32));
      if (bit % 32 + kSampleBits > 32)
        dut_->adc_sample[bit / 32 + 1] |= static_cast<uint32_t>(code >> (32 - bit % 32));
    }
    dut_->adc_over_range = beat.over_range;
    dut_->adc_frame_sync = (b % frame_beats()) == 0;
  }

  static constexpr uint64_t frame_beats() { return static_cast<uint64_t>(kBlockLen) * kBlocks; }

  void sample_system_outputs() {
    // Stream: tready is high, so a beat moves on every edge with tvalid
    if (dut_->axis_tvalid) {
      const bool user = dut_->axis_tuser & 1;
      const bool last = dut_->axis_tlast;
      if (dut_->axis_tuser & 2) {
        if (!user) framing_errors_++;
        break_marks_++;
      }
      if (user) block_position_ = 0;
      if (block_position_ != kNever) {
        const bool expect_last = block_position_ == kBlockLen - 1;
        if (last != expect_last || (block_position_ > 0 && user)) framing_errors_++;
        block_position_ = last ? kNever : block_position_ + 1;
      } else {
        framing_errors_++;
      }
      if (stream_beats_ >= record_first_ && record_.size() < record_beats_) {
        std::array<int16_t, kLanes> lanes;
        for (int i = 0; i < kLanes; i++) {
          const int bit = i * kOutBits;
          lanes[i] = static_cast<int16_t>(dut_->axis_tdata[bit / 32] >> (bit % 32));
        }
        record_.push_back(lanes);
      }
      stream_beats_++;
    }

    // Loop lock bits of the status port, first rise of each
    for (int t = 0; t < 3; t++)
      if (status_lock_edge_[t] == kNever && (dut_->status >> (ELB_STATUS_LOOP_LOCK_SHIFT + t)) & 1)
        status_lock_edge_[t] = adc_edges_;

    if (apb_phase_ == ApbPhase::kAccess && dut_->apb_pready) {
      apb_rdata_ = dut_->apb_prdata;
      apb_slverr_ = dut_->apb_pslverr;
      apb_done_ = true;
    }
  }

  void drive_apb() {
    switch (apb_phase_) {
      case ApbPhase::kRequest:
        dut_->apb_psel = 1;
        dut_->apb_penable = 0;
        dut_->apb_pwrite = apb_write_;
        dut_->apb_paddr = apb_address_;
        dut_->apb_pwdata = apb_write_ ? apb_wdata_ : 0;
        dut_->apb_pstrb = apb_write_ ? 0xF : 0x0;
        apb_phase_ = ApbPhase::kSetup;
        break;
      case ApbPhase::kSetup:
        dut_->apb_penable = 1;
        apb_done_ = false;
        apb_phase_ = ApbPhase::kAccess;
        break;
      case ApbPhase::kAccess:
        if (apb_done_) {
          dut_->apb_psel = 0;
          dut_->apb_penable = 0;
          dut_->apb_pwrite = 0;
          apb_phase_ = ApbPhase::kIdle;
        }
        break;
      case ApbPhase::kIdle:
        break;
    }
  }

  Converter& converter_;
  std::unique_ptr<VerilatedContext> context_;
  std::unique_ptr<Vdut> dut_;

  uint64_t next_adc_ = 0;
  uint64_t next_sys_ = 0;
  uint64_t sys_half_ = 0;
  uint64_t adc_edges_ = 0;
  uint64_t sys_edges_ = 0;
  uint64_t start_edge_ = kNever;
  uint64_t status_lock_edge_[3] = {kNever, kNever, kNever};
  uint64_t step_edge_ = kNever;
  int step_sub_ = 0;
  double step_gain_ = 0.0;
  double step_skew_ = 0.0;

  ApbPhase apb_phase_ = ApbPhase::kIdle;
  uint32_t apb_address_ = 0;
  bool apb_write_ = false;
  uint32_t apb_wdata_ = 0;
  uint32_t apb_rdata_ = 0;
  bool apb_slverr_ = false;
  bool apb_done_ = false;

  uint64_t stream_beats_ = 0;
  uint64_t block_position_ = kNever;
  uint64_t framing_errors_ = 0;
  uint64_t break_marks_ = 0;
  uint64_t record_first_ = kNever;
  size_t record_beats_ = 0;
  std::vector<std::array<int16_t, kLanes>> record_;
};

struct Coefficients {
  uint32_t word[3][kSubadcs];
};

Coefficients read_coefficients(Bench& bench, bool gos, bool offsets = true) {
  Coefficients set{};
  for (int k = 0; k < kSubadcs; k++) {
    set.word[0][k] = offsets ? bench.read(ELB_OFFSET(k)) : 0;
    set.word[1][k] = bench.read(ELB_GAIN(k));
    set.word[2][k] = gos ? bench.read(ELB_SKEW(k)) : 0;
  }
  return set;
}

std::string describe(const Coefficients& set, int types) {
  std::string text;
  char part[64];
  for (int t = 0; t < types; t++) {
    text += std::string(t ? "; " : "") + kTypeNames[t];
    for (int k = 0; k < kSubadcs; k++) {
      std::snprintf(part, sizeof part, " %" PRId32, static_cast<int32_t>(set.word[t][k]));
      text += part;
    }
  }
  return text;
}

// Gains and skews as one set. A step sequence that lands between two reads of a pass would mix
// values from before and after it, so passes are repeated until two in a row agree.
Coefficients read_set(Bench& bench, bool gos) {
  Coefficients previous = read_coefficients(bench, gos, false);
  for (int pass = 0; pass < 8; pass++) {
    const Coefficients current = read_coefficients(bench, gos, false);
    if (std::memcmp(&current, &previous, sizeof current) == 0) return current;
    previous = current;
  }
  fail("gains and skews still moving after 9 passes over the set");
}

// Error of the set against the centred correction of the converter's mismatch, in ppm, with the
// common mode of the gains and of the skews removed, as the loop model computes it
void differential_error(const Converter& converter, const Coefficients& set,
                        double error[3][kSubadcs]) {
  double inverse[kSubadcs];
  double inverse_sum = 0.0;
  double skew_mean = 0.0;
  for (int k = 0; k < kSubadcs; k++) {
    inverse[k] = 1.0 / (1.0 + converter.gain[k]);
    inverse_sum += inverse[k];
    skew_mean += converter.skew[k] / kSubadcs;
  }
  for (int k = 0; k < kSubadcs; k++) {
    const double ideal_gain = kSubadcs * inverse[k] / inverse_sum * kGainOne;
    const double ideal_skew = -(converter.skew[k] - skew_mean) * kGainOne;
    error[0][k] = 0.0;
    error[1][k] = (static_cast<double>(set.word[1][k]) - ideal_gain) / kPpm;
    error[2][k] = (static_cast<double>(static_cast<int32_t>(set.word[2][k])) - ideal_skew) / kPpm;
  }
  for (int t = 1; t < 3; t++) {
    double mean = 0.0;
    for (int k = 0; k < kSubadcs; k++) mean += error[t][k] / kSubadcs;
    for (int k = 0; k < kSubadcs; k++) error[t][k] -= mean;
  }
}

// Re-convergence of the stepped sub-converter, measured like the loop model. The settled
// residual of a type is the RMS error of its decision-driven coefficients (1 to 3) over the
// polls in the last quarter of the run before the step. The re-convergence time is the first
// poll after the step whose error of the stepped coefficient is within twice that residual.
class Recovery {
 public:
  Recovery(const Options& options, int types, const Converter& converter)
      : options_(options), types_(types), converter_(converter) {
    if (!options.trace.empty()) {
      trace_ = std::fopen(options.trace.c_str(), "w");
      if (!trace_) fail("cannot open %s", options.trace.c_str());
      std::fprintf(trace_, "# samples, gains 0..3, skews 0..3, errors of gains 0..3 and skews "
                           "0..3 in ppm, LOOP_STATE and LOOP_GEAR of the stepped gain and skew\n");
    }
    for (auto& watch : watches_) watch = Watch{};
  }
  ~Recovery() {
    if (trace_) std::fclose(trace_);
  }

  void poll(Bench& bench) {
    const Coefficients set = read_set(bench, types_ == 3);
    uint32_t state[3] = {};
    uint32_t gear[3] = {};
    for (int t = 1; t < types_; t++) {
      const int c = t * kSubadcs + options_.step_sub;
      state[t] = bench.read(ELB_LOOP_STATE(c));
      gear[t] = bench.read(ELB_LOOP_GEAR(c));
    }
    const uint64_t sample = bench.samples_since_start();
    const bool after = bench.stepped();
    double error[3][kSubadcs];
    differential_error(converter_, set, error);

    for (int t = 1; t < types_; t++) {
      Watch& watch = watches_[t];
      const double value = std::fabs(error[t][options_.step_sub]);
      const Loop loop{(state[t] & ELB_LOOP_STATE_LOCKED_MASK) != 0,
                      (gear[t] & ELB_LOOP_GEAR_GEAR_MASK) >> ELB_LOOP_GEAR_GEAR_SHIFT,
                      (gear[t] & ELB_LOOP_GEAR_DROPS_MASK) >> ELB_LOOP_GEAR_DROPS_SHIFT};
      if (!after) {
        if (sample > options_.step_at - options_.step_at / 4) {
          for (int k = 1; k < kSubadcs; k++) watch.square += error[t][k] * error[t][k];
          watch.count += kSubadcs - 1;
        }
        watch.before = loop;
        continue;
      }

      if (!watch.started) {
        watch.started = true;
        watch.residual = watch.count ? std::sqrt(watch.square / watch.count) : NAN;
        watch.lowest = loop;
        watch.last_logged = watch.before;
      }
      const uint64_t since = sample - options_.step_at;
      if (watch.back == Bench::kNever && value <= 2.0 * watch.residual) watch.back = since;
      if (value < watch.closest) {
        watch.closest = value;
        watch.closest_at = since;
      }
      watch.final = value;
      if (rank(loop) < rank(watch.lowest)) watch.lowest = loop;
      watch.end = loop;
      if (!(loop == watch.last_logged) && watch.logged < kLoggedChanges) {
        std::printf("spur: %s %d %s at %" PRIu64 " samples after the step, error %.0f %s\n",
                    kTypeNames[t], options_.step_sub, describe_loop(loop).c_str(), since, value,
                    kUnits[t]);
        std::fflush(stdout);
        watch.last_logged = loop;
        watch.logged++;
      }
    }

    if (trace_) {
      std::fprintf(trace_, "%" PRIu64, sample);
      for (int t = 1; t < 3; t++)
        for (int k = 0; k < kSubadcs; k++)
          std::fprintf(trace_, " %" PRId32, static_cast<int32_t>(set.word[t][k]));
      for (int t = 1; t < 3; t++)
        for (int k = 0; k < kSubadcs; k++) std::fprintf(trace_, " %.1f", error[t][k]);
      for (int t = 1; t < 3; t++) std::fprintf(trace_, " 0x%08X 0x%08X", state[t], gear[t]);
      std::fprintf(trace_, "\n");
    }
  }

  // One line per watched type for the table, then the verdict
  bool report() const {
    bool back = true;
    for (int t = 1; t < types_; t++) {
      const Watch& watch = watches_[t];
      if (!watch.started) fail("no coefficient poll after the step");
      if (!watch.count || !std::isfinite(watch.residual))
        fail("no coefficient poll in the last quarter before the step");
      const double limit = 2.0 * watch.residual;
      if (watch.back != Bench::kNever) {
        std::printf("spur: %s %d back within %.0f %s (twice the settled residual %.1f) after "
                    "%" PRIu64 " samples, %.3f ms\n",
                    kTypeNames[t], options_.step_sub, limit, kUnits[t], watch.residual,
                    watch.back, watch.back / kSampleRate * 1e3);
      } else {
        std::printf("spur: %s %d not back within %.0f %s (twice the settled residual %.1f) "
                    "after %" PRIu64 " samples: closest %.0f at %" PRIu64 " samples, %.0f at the "
                    "end\n",
                    kTypeNames[t], options_.step_sub, limit, kUnits[t], watch.residual,
                    options_.samples - options_.step_at, watch.closest, watch.closest_at,
                    watch.final);
        back = false;
      }
      std::printf("spur: %s %d before the step %s, lowest after it %s, at the end %s\n",
                  kTypeNames[t], options_.step_sub, describe_loop(watch.before).c_str(),
                  describe_loop(watch.lowest).c_str(), describe_loop(watch.end).c_str());
      const std::string time = watch.back == Bench::kNever ? "-" : std::to_string(watch.back);
      char ms[32] = "-";
      if (watch.back != Bench::kNever)
        std::snprintf(ms, sizeof ms, "%.3f", watch.back / kSampleRate * 1e3);
      std::printf("recovery: %s %.1f %.1f %s %s %s %s %s %.0f %.0f\n", kTypeNames[t],
                  watch.residual, limit, time.c_str(), ms, short_loop(watch.before).c_str(),
                  short_gear(watch.lowest).c_str(), short_loop(watch.end).c_str(), watch.closest,
                  watch.final);
    }
    return back;
  }

 private:
  struct Loop {
    bool locked = false;
    unsigned gear = 0;
    unsigned drops = 0;
    bool operator==(const Loop& other) const {
      return locked == other.locked && gear == other.gear && drops == other.drops;
    }
  };

  struct Watch {
    double square = 0.0;
    uint64_t count = 0;
    double residual = NAN;
    bool started = false;
    uint64_t back = Bench::kNever;
    double closest = INFINITY;
    uint64_t closest_at = 0;
    double final = NAN;
    Loop before;
    Loop lowest;
    Loop end;
    Loop last_logged;
    int logged = 0;
  };

  static constexpr int kLoggedChanges = 48;
  static constexpr const char* kUnits[3] = {"LSB", "ppm", "ppm Ts"};

  // ACQUIRE ranks below every gear
  static int rank(const Loop& loop) { return loop.locked ? static_cast<int>(loop.gear) + 1 : 0; }

  static std::string describe_loop(const Loop& loop) {
    return (loop.locked ? "locked in gear " + std::to_string(loop.gear) : std::string("acquiring")) +
           ", " + std::to_string(loop.drops) + " drops";
  }

  // Gear or acq, and the drop count after a slash
  static std::string short_gear(const Loop& loop) {
    return loop.locked ? std::to_string(loop.gear) : std::string("acq");
  }
  static std::string short_loop(const Loop& loop) {
    return short_gear(loop) + "/" + std::to_string(loop.drops);
  }

  const Options& options_;
  const int types_;
  const Converter& converter_;
  Watch watches_[3];
  FILE* trace_ = nullptr;
};

// Holds the loops, moves the tones onto their bins and keeps records x 1,024 stream beats in a
// dump. Beats sampled before the move but not yet streamed are fewer than the FIFO depth plus the
// pipeline, so skipping 256 stream beats clears them all. The set must not move meanwhile.
Coefficients held_record(Bench& bench, Converter& converter, bool gos, int types, uint32_t enable,
                         uint32_t hold, const Options& options, const std::string& path,
                         const std::string& tones, uint32_t summary) {
  bench.write(ELB_LOOP_CTRL, enable | hold);
  bench.run_adc(128);
  const uint64_t samples = bench.samples_since_start();
  const Coefficients frozen = read_coefficients(bench, gos);
  std::printf("spur: coefficients held after %" PRIu64 " samples: %s\n", samples,
              describe(frozen, types).c_str());

  converter.retune();
  const size_t beats = static_cast<size_t>(kRecordBeats) * options.records;
  bench.record_from(bench.stream_beats() + kRecordSkip, beats);
  const uint64_t limit = bench.adc_edges() + 4 * (kRecordSkip + beats);
  while (!bench.record_full()) {
    bench.run_adc(64);
    if (bench.adc_edges() > limit) fail("stream gave no %zu beats after the tones moved", beats);
  }
  const Coefficients after = read_coefficients(bench, gos);
  if (std::memcmp(&after, &frozen, sizeof after) != 0)
    fail("coefficients moved during the record: %s", describe(after, types).c_str());

  FILE* dump = std::fopen(path.c_str(), "w");
  if (!dump) fail("cannot open %s", path.c_str());
  std::fprintf(dump, "# variant %s, seed %" PRIu64 ", %" PRIu64 " samples before hold\n",
               options.variant.c_str(), options.seed, samples);
  std::fprintf(dump, "# tones %s\n", tones.c_str());
  std::fprintf(dump, "# records %d\n", options.records);
  std::fprintf(dump, "# coefficients %s\n", describe(frozen, types).c_str());
  std::fprintf(dump, "# LOOP_SUMMARY 0x%X\n", summary);
  for (const auto& beat : bench.record()) {
    for (int i = 0; i < kLanes; i++) std::fprintf(dump, i ? " %d" : "%d", beat[i]);
    std::fprintf(dump, "\n");
  }
  if (std::fclose(dump) != 0) fail("cannot write %s", path.c_str());
  std::printf("spur: dump of %d records of %d beats in %s\n", options.records, kRecordBeats,
              path.c_str());
  std::fflush(stdout);
  return frozen;
}

}  // namespace

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  const Options options = parse_options(argc, argv);
  const bool gos = options.variant == "gos";
  const int types = gos ? 3 : 2;
  const auto wall_start = std::chrono::steady_clock::now();

  Converter converter(options.seed, gos, options.gain, options.offset, options.skew);
  std::printf("spur: variant %s, seed %" PRIu64 ", %" PRIu64 " samples, %d threads\n",
              options.variant.c_str(), options.seed, options.samples, ELB_SPUR_THREADS);
  for (int k = 0; k < kSubadcs; k++)
    std::printf("spur: sub-converter %d gain %+.3f, offset %+.1f LSB, skew %+.4f Ts\n", k,
                converter.gain[k], converter.offset[k], converter.skew[k]);
  std::string tones;
  for (int t = 0; t < elb_spur::kTones; t++)
    tones += (t ? "," : "") + std::to_string(converter.tone_bin[t]);
  std::printf("spur: tones on bins %s of the record, detuned while the loops run\n",
              tones.c_str());
  std::fflush(stdout);

  Bench bench(options, converter);

  // Resets: the converter side leaves reset first, then the system side
  bench.set_resets(false, false);
  bench.run_adc(8);
  bench.set_resets(true, false);
  bench.run_adc(3);
  bench.set_resets(true, true);
  bench.run_adc(16);

  const uint32_t id = bench.read(ELB_ID);
  if (id != (gos ? ELB_ID_RESET_GOS : ELB_ID_RESET_GO))
    fail("ID reads 0x%08X, not the %s value", id, options.variant.c_str());
  for (int tries = 0; !(bench.read(ELB_STATUS) & ELB_STATUS_CONV_READY_MASK); tries++)
    if (tries > 1000) fail("converter domain never ready");

  bench.write(ELB_FRAME_CFG, ELB_FRAME_CFG_VALUE(kBlockLen, kBlocks));
  for (const auto& [address, data] : options.writes) {
    bench.write(address, data);
    std::printf("spur: wrote 0x%08X to 0x%03X\n", data, address);
  }
  uint32_t enable = 0;
  uint32_t hold = 0;
  for (int t = 0; options.loops && t < types; t++) {
    enable |= 1u << (ELB_LOOP_CTRL_ENABLE_SHIFT + t);
    hold |= 1u << (ELB_LOOP_CTRL_HOLD_SHIFT + t);
  }
  bench.write(ELB_LOOP_CTRL, enable);

  std::unique_ptr<Recovery> recovery;
  if (options.step_at) {
    bench.schedule_step(options.step_at, options.step_sub, options.step_gain, options.step_skew);
    recovery.reset(new Recovery(options, types, converter));
    std::printf("spur: step change after %" PRIu64 " samples on sub-converter %d: gain %+.4f",
                options.step_at, options.step_sub, options.step_gain);
    if (gos) std::printf(", skew %+.4f Ts", options.step_skew);
    std::printf("\n");
    std::fflush(stdout);
  }

  // Loops run; LOOP_SUMMARY is polled for the first lock of each loop type, and with a step
  // change the gains and skews are polled too
  uint64_t poll_lock[3] = {Bench::kNever, Bench::kNever, Bench::kNever};
  uint64_t next_progress = options.progress_beats;
  bool checkpoint_due = options.checkpoint != 0;
  while (bench.samples_since_start() < options.samples) {
    const uint64_t until = checkpoint_due ? options.checkpoint : options.samples;
    const uint64_t left = (until - bench.samples_since_start() + kLanes - 1) / kLanes;
    bench.run_adc(std::min<uint64_t>(options.poll_beats, left));
    if (checkpoint_due && bench.samples_since_start() >= options.checkpoint) {
      // Held figures on the way, then the tones move off their bins and the loops go on
      checkpoint_due = false;
      held_record(bench, converter, gos, types, enable, hold, options, options.checkpoint_dump,
                  tones, bench.read(ELB_LOOP_SUMMARY));
      converter.detune_again();
      bench.write(ELB_LOOP_CTRL, enable);
      continue;
    }
    const uint32_t summary = bench.read(ELB_LOOP_SUMMARY);
    for (int t = 0; t < types; t++)
      if (poll_lock[t] == Bench::kNever && ((summary >> t) & 1))
        poll_lock[t] = bench.samples_since_start();
    if (recovery) recovery->poll(bench);
    if (options.progress_beats && bench.adc_edges() >= next_progress) {
      next_progress += options.progress_beats;
      std::printf("spur: %" PRIu64 " samples, LOOP_SUMMARY 0x%X, %.0f s\n",
                  bench.samples_since_start(), summary,
                  std::chrono::duration<double>(std::chrono::steady_clock::now() - wall_start)
                      .count());
      std::fflush(stdout);
    }
  }
  const uint64_t run_samples = bench.samples_since_start();
  const uint32_t summary = bench.read(ELB_LOOP_SUMMARY);

  std::string line = "spur: first lock in samples, LOOP_SUMMARY poll every " +
                     std::to_string(options.poll_beats) + " beats:";
  for (int t = 0; t < types; t++)
    line += std::string(" ") + kTypeNames[t] + " " +
            (poll_lock[t] == Bench::kNever ? "never" : std::to_string(poll_lock[t]));
  std::printf("%s\n", line.c_str());
  line = "spur: first lock in samples, status port:";
  for (int t = 0; t < types; t++) {
    const uint64_t edge = bench.status_lock_edge(t);
    line += std::string(" ") + kTypeNames[t] + " " +
            (edge == Bench::kNever ? "never"
                                   : std::to_string((edge - bench.start_edge()) * kLanes));
  }
  std::printf("%s\n", line.c_str());
  std::printf("spur: LOOP_SUMMARY 0x%X after %" PRIu64 " samples\n", summary, run_samples);

  // Hold the loops and let any step sequence in flight finish before the set is read
  const bool record = !options.dump.empty();
  if (record) {
    held_record(bench, converter, gos, types, enable, hold, options, options.dump, tones, summary);
  } else {
    std::printf("spur: coefficients at the end: %s\n",
                describe(read_coefficients(bench, gos), types).c_str());
  }
  for (int k = 0; k < kSubadcs * types; k++) {
    const uint32_t state = bench.read(ELB_LOOP_STATE(k));
    const uint32_t gear = bench.read(ELB_LOOP_GEAR(k));
    std::printf("spur: LOOP_STATE[%d] 0x%08X, LOOP_GEAR[%d] 0x%08X\n", k, state, k, gear);
  }

  const uint32_t alarm = bench.read(ELB_ALARM);
  const uint32_t drops = bench.read(ELB_DROP_COUNT);
  const uint32_t frame = bench.read(ELB_FRAME_STATUS);
  std::printf("spur: ALARM 0x%03X, DROP_COUNT %u, FRAME_STATUS 0x%08X, stream beats %" PRIu64
              ", framing errors %" PRIu64 ", break marks %" PRIu64 ", clipped samples %" PRIu64
              "\n",
              alarm, drops, frame, bench.stream_beats(), bench.framing_errors(),
              bench.break_marks(), converter.clipped);

  const double seconds =
      std::chrono::duration<double>(std::chrono::steady_clock::now() - wall_start).count();
  std::printf("spur: %" PRIu64 " converter cycles in %.1f s, %.0f cycles/s\n", bench.adc_edges(),
              seconds, bench.adc_edges() / seconds);

  const bool back = !recovery || recovery->report();
  if (alarm & (ELB_ALARM_OVERFLOW_MASK | ELB_ALARM_UNDERFLOW_MASK | ELB_ALARM_FRAME_MASK))
    fail("stream alarm raised (ALARM 0x%03X)", alarm);
  if (drops != 0) fail("%u blocks dropped", drops);
  if (bench.framing_errors() != 0) fail("%" PRIu64 " beats out of block order", bench.framing_errors());
  // Only the first block after frame lock may carry the break mark
  if (bench.break_marks() > 1)
    fail("%" PRIu64 " blocks with the break mark, where only the first after lock may have it",
         bench.break_marks());
  for (int t = 0; options.loops && t < types; t++)
    if (!((summary >> t) & 1)) fail("%s loop not locked at the end of the run", kTypeNames[t]);
  if (!back) fail("not back within twice the settled residual by the end of the run");
  return 0;
}
