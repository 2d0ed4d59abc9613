// Spur run of the compiled top level, without a scoreboard

#include <chrono>
#include <cinttypes>
#include <cstdarg>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <memory>
#include <string>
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
    } else if (arg.rfind("+verilator+", 0) == 0) {
      continue;
    } else {
      fail("unknown option %s (--variant gos|go, --seed N, --samples N|2^N, --poll-beats N, "
           "--dump FILE, --gain G, --offset LSB, --skew TS, --no-loops, --progress-beats N)",
           arg.c_str());
    }
  }
  if (options.variant != "gos" && options.variant != "go") fail("variant must be gos or go");
  if (options.poll_beats == 0) fail("--poll-beats must be at least 1");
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

  // Keep 1,024 stream beats starting at stream beat first
  void record_from(uint64_t first) {
    record_first_ = first;
    record_.clear();
    record_.reserve(kRecordBeats);
  }
  bool record_full() const { return record_.size() == kRecordBeats; }
  const std::vector<std::array<int16_t, kLanes>>& record() const { return record_; }

  uint64_t adc_edges() const { return adc_edges_; }
  uint64_t start_edge() const { return start_edge_; }
  uint64_t stream_beats() const { return stream_beats_; }
  uint64_t framing_errors() const { return framing_errors_; }
  uint64_t samples_since_start() const {
    return start_edge_ == kNever ? 0 : (adc_edges_ - start_edge_) * kLanes;
  }
  uint64_t status_lock_edge(int type) const { return status_lock_edge_[type]; }

  static constexpr uint64_t kNever = ~0ull;

 private:
  enum class ApbPhase { kIdle, kRequest, kSetup, kAccess };

  void drive_beat(uint64_t b) {
    Beat beat;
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
      const bool user = dut_->axis_tuser;
      const bool last = dut_->axis_tlast;
      if (user) block_position_ = 0;
      if (block_position_ != kNever) {
        const bool expect_last = block_position_ == kBlockLen - 1;
        if (last != expect_last || (block_position_ > 0 && user)) framing_errors_++;
        block_position_ = last ? kNever : block_position_ + 1;
      } else {
        framing_errors_++;
      }
      if (stream_beats_ >= record_first_ && record_.size() < kRecordBeats) {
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
  uint64_t record_first_ = kNever;
  std::vector<std::array<int16_t, kLanes>> record_;
};

struct Coefficients {
  uint32_t word[3][kSubadcs];
};

Coefficients read_coefficients(Bench& bench, bool gos) {
  Coefficients set{};
  for (int k = 0; k < kSubadcs; k++) {
    set.word[0][k] = bench.read(ELB_OFFSET(k));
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
  if (id != (gos ? ELB_ID_VALUE_GOS : ELB_ID_VALUE_GO))
    fail("ID reads 0x%08X, not the %s value", id, options.variant.c_str());
  for (int tries = 0; !(bench.read(ELB_STATUS) & ELB_STATUS_CONV_READY); tries++)
    if (tries > 1000) fail("converter domain never ready");

  bench.write(ELB_FRAME_CFG, ELB_FRAME_CFG_VALUE(kBlockLen, kBlocks));
  uint32_t enable = 0;
  uint32_t hold = 0;
  for (int t = 0; options.loops && t < types; t++) {
    enable |= ELB_LOOP_CTRL_ENABLE(t);
    hold |= ELB_LOOP_CTRL_HOLD(t);
  }
  bench.write(ELB_LOOP_CTRL, enable);

  // Loops run; LOOP_SUMMARY is polled for the first lock of each loop type
  uint64_t poll_lock[3] = {Bench::kNever, Bench::kNever, Bench::kNever};
  uint64_t next_progress = options.progress_beats;
  while (bench.samples_since_start() < options.samples) {
    const uint64_t left = (options.samples - bench.samples_since_start() + kLanes - 1) / kLanes;
    bench.run_adc(std::min<uint64_t>(options.poll_beats, left));
    const uint32_t summary = bench.read(ELB_LOOP_SUMMARY);
    for (int t = 0; t < types; t++)
      if (poll_lock[t] == Bench::kNever && ((summary >> t) & 1))
        poll_lock[t] = bench.samples_since_start();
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
  bench.write(ELB_LOOP_CTRL, enable | hold);
  bench.run_adc(128);
  const Coefficients frozen = read_coefficients(bench, gos);
  std::printf("spur: coefficients held: %s\n", describe(frozen, types).c_str());
  for (int k = 0; k < kSubadcs * types; k++) {
    const uint32_t state = bench.read(ELB_LOOP_STATE(k));
    std::printf("spur: LOOP_STATE[%d] 0x%08X\n", k, state);
  }

  // Tones onto their bins from the next beat. Beats sampled before it but not yet streamed are
  // fewer than the FIFO depth plus the pipeline, so skipping 256 stream beats clears them all.
  converter.retune();
  bench.record_from(bench.stream_beats() + kRecordSkip);
  const uint64_t limit = bench.adc_edges() + 4 * (kRecordSkip + kRecordBeats);
  while (!bench.record_full()) {
    bench.run_adc(64);
    if (bench.adc_edges() > limit) fail("stream gave no %d beats after the tones moved", kRecordBeats);
  }

  // The set must not have moved while the record passed
  const Coefficients after = read_coefficients(bench, gos);
  if (std::memcmp(&after, &frozen, sizeof after) != 0)
    fail("coefficients moved during the record: %s", describe(after, types).c_str());
  const uint32_t alarm = bench.read(ELB_ALARM);
  const uint32_t drops = bench.read(ELB_DROP_COUNT);
  const uint32_t frame = bench.read(ELB_FRAME_STATUS);
  std::printf("spur: ALARM 0x%03X, DROP_COUNT %u, FRAME_STATUS 0x%08X, stream beats %" PRIu64
              ", framing errors %" PRIu64 ", clipped samples %" PRIu64 "\n",
              alarm, drops, frame, bench.stream_beats(), bench.framing_errors(),
              converter.clipped);

  // Write the dump before judging, so that a failed run can still be looked at
  FILE* dump = std::fopen(options.dump.c_str(), "w");
  if (!dump) fail("cannot open %s", options.dump.c_str());
  std::fprintf(dump, "# variant %s, seed %" PRIu64 ", %" PRIu64 " samples before hold\n",
               options.variant.c_str(), options.seed, run_samples);
  std::fprintf(dump, "# tones %s\n", tones.c_str());
  std::fprintf(dump, "# coefficients %s\n", describe(frozen, types).c_str());
  std::fprintf(dump, "# LOOP_SUMMARY 0x%X\n", summary);
  for (const auto& beat : bench.record()) {
    for (int i = 0; i < kLanes; i++) std::fprintf(dump, i ? " %d" : "%d", beat[i]);
    std::fprintf(dump, "\n");
  }
  if (std::fclose(dump) != 0) fail("cannot write %s", options.dump.c_str());

  const double seconds =
      std::chrono::duration<double>(std::chrono::steady_clock::now() - wall_start).count();
  std::printf("spur: %" PRIu64 " converter cycles in %.1f s, %.0f cycles/s\n", bench.adc_edges(),
              seconds, bench.adc_edges() / seconds);

  if (alarm & (ELB_ALARM_OVERFLOW | ELB_ALARM_UNDERFLOW | ELB_ALARM_FRAME))
    fail("stream alarm raised (ALARM 0x%03X)", alarm);
  if (drops != 0) fail("%u blocks dropped", drops);
  if (bench.framing_errors() != 0) fail("%" PRIu64 " beats out of block order", bench.framing_errors());
  for (int t = 0; options.loops && t < types; t++)
    if (!((summary >> t) & 1)) fail("%s loop not locked at the end of the run", kTypeNames[t]);
  std::printf("spur: dump of %d beats in %s\n", kRecordBeats, options.dump.c_str());
  return 0;
}
