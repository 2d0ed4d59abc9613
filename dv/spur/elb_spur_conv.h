// Four-way interleaved converter on a multitone, beat by beat
#ifndef ELB_SPUR_CONV_H
#define ELB_SPUR_CONV_H

#include <algorithm>
#include <array>
#include <cmath>
#include <cstdint>
#include <vector>

namespace elb_spur {

constexpr int kLanes = 16;
constexpr int kSubadcs = 4;
constexpr int kRecord = 16384;
constexpr int kRecordBeats = kRecord / kLanes;
constexpr int kTones = 16;
constexpr double kFullScale = 2048.0;
constexpr double kTwoPi = 6.283185307179586476925286766559;

// xoshiro256** seeded through splitmix64, with Gaussian pairs by Box-Muller
class Random {
 public:
  explicit Random(uint64_t seed) {
    for (auto& word : state_) {
      seed += 0x9E3779B97F4A7C15ull;
      uint64_t z = seed;
      z = (z ^ (z >> 30)) * 0xBF58476D1CE4E5B9ull;
      z = (z ^ (z >> 27)) * 0x94D049BB133111EBull;
      word = z ^ (z >> 31);
    }
  }

  uint64_t next() {
    const uint64_t result = rotl(state_[1] * 5, 7) * 9;
    const uint64_t t = state_[1] << 17;
    state_[2] ^= state_[0];
    state_[3] ^= state_[1];
    state_[1] ^= state_[2];
    state_[0] ^= state_[3];
    state_[2] ^= t;
    state_[3] = rotl(state_[3], 45);
    return result;
  }

  // Uniform in [0, 1)
  double uniform() { return static_cast<double>(next() >> 11) * 0x1.0p-53; }
  double uniform(double low, double high) { return low + (high - low) * uniform(); }
  int64_t integer(int64_t low, int64_t high) {
    return low + static_cast<int64_t>(next() % static_cast<uint64_t>(high - low + 1));
  }
  double sign() { return (next() >> 63) ? 1.0 : -1.0; }

  double gaussian() {
    if (spare_valid_) {
      spare_valid_ = false;
      return spare_;
    }
    const double radius = std::sqrt(-2.0 * std::log(1.0 - uniform()));
    const double angle = kTwoPi * uniform();
    spare_ = radius * std::sin(angle);
    spare_valid_ = true;
    return radius * std::cos(angle);
  }

 private:
  static uint64_t rotl(uint64_t x, int k) { return (x << k) | (x >> (64 - k)); }
  std::array<uint64_t, 4> state_{};
  double spare_ = 0.0;
  bool spare_valid_ = false;
};

struct Beat {
  std::array<int16_t, kLanes> code;
  uint16_t over_range;
};

class Converter {
 public:
  double gain[kSubadcs];
  double offset[kSubadcs];
  double skew[kSubadcs];
  int tone_bin[kTones];
  double detune[kTones];
  double phase[kTones];
  double amplitude;
  double noise_rms = 0.5;
  uint64_t clipped = 0;

  // Worst corners with both signs present, tones on distinct image orbits, a random fraction
  // of a bin off their bins while the loops run
  Converter(uint64_t seed, bool with_skew, double gain_corner = 0.03, double offset_corner = 48.0,
            double skew_corner = 0.01, double peak_dbfs = -6.0)
      : random_(seed), noise_(seed * 0x2545F4914F6CDD1Dull + 1), with_skew_(with_skew) {
    mixed_signs(gain, gain_corner);
    mixed_signs(offset, offset_corner);
    if (with_skew) {
      mixed_signs(skew, skew_corner);
    } else {
      std::fill(std::begin(skew), std::end(skew), 0.0);
    }
    amplitude = kFullScale * std::pow(10.0, peak_dbfs / 20.0) / kTones;
    pick_tones();
    for (int t = 0; t < kTones; t++) {
      phase[t] = random_.uniform(0.0, kTwoPi);
      detune[t] = random_.uniform(0.1, 0.4) * random_.sign();
      running_detune_[t] = detune[t];
    }
    prepare();
  }

  // Tones onto their bins: the waveform then repeats every record, so it comes from a table
  void retune() {
    std::fill(std::begin(detune), std::end(detune), 0.0);
    prepare();
    table_.assign(static_cast<size_t>(kRecordBeats) * kLanes, 0.0);
    for (int b = 0; b < kRecordBeats; b++) analog(b, &table_[static_cast<size_t>(b) * kLanes]);
  }

  // Tones back off their bins, for the loops to run on after a held record
  void detune_again() {
    std::copy(std::begin(running_detune_), std::end(running_detune_), std::begin(detune));
    table_.clear();
    prepare();
  }

  // Step change of one sub-converter's mismatch, from the next beat on. A converter built without
  // skew mismatch keeps none.
  void step_change(int subconverter, double gain_step, double skew_step) {
    gain[subconverter] += gain_step;
    if (with_skew_) skew[subconverter] += skew_step;
    const bool on_bins = !table_.empty();
    table_.clear();
    prepare();
    if (on_bins) retune();
  }

  // Codes and over-range bits of beat b
  void beat(uint64_t b, Beat& out) {
    double value[kLanes];
    if (table_.empty()) {
      analog(b, value);
    } else {
      std::copy_n(&table_[static_cast<size_t>(b % kRecordBeats) * kLanes], kLanes, value);
    }
    out.over_range = 0;
    for (int i = 0; i < kLanes; i++) {
      double level = std::nearbyint(value[i] + noise_rms * noise_.gaussian());
      if (level > 2047.0 || level < -2048.0) {
        level = std::clamp(level, -2048.0, 2047.0);
        out.over_range |= static_cast<uint16_t>(1u << i);
        clipped++;
      }
      out.code[i] = static_cast<int16_t>(level);
    }
  }

 private:
  void mixed_signs(double* values, double corner) {
    bool positive = false;
    bool negative = false;
    while (!(positive && negative)) {
      positive = negative = false;
      for (int k = 0; k < kSubadcs; k++) {
        const double sign = random_.sign();
        values[k] = corner * sign;
        (sign > 0.0 ? positive : negative) = true;
      }
    }
  }

  // Bins in 0.05..0.45 fs whose image orbits (bin mod fs/4 and its mirror) keep clear of the
  // offset bins and of each other, so no image lands on a tone
  void pick_tones() {
    const int low = static_cast<int>(std::ceil(0.05 * kRecord));
    const int high = static_cast<int>(std::floor(0.45 * kRecord));
    const int quarter = kRecord / kSubadcs;
    std::vector<int> orbits;
    int chosen = 0;
    while (chosen < kTones) {
      const int bin = static_cast<int>(random_.integer(low, high));
      const int residue = bin % quarter;
      const int orbit = std::min(residue, quarter - residue);
      bool clash = orbit < 8 || std::abs(orbit - quarter / 2) < 8;
      for (int other : orbits) clash = clash || std::abs(orbit - other) < 2;
      if (clash) continue;
      tone_bin[chosen++] = bin;
      orbits.push_back(orbit);
    }
    std::sort(tone_bin, tone_bin + kTones);
  }

  // Lane constants: amplitude, gain, phase and the sub-converter's own sampling instant
  void prepare() {
    phasor_beat_ = ~0ull;
    for (int t = 0; t < kTones; t++) {
      const double cycles = (tone_bin[t] + detune[t]) / kRecord;
      rotation_re_[t] = std::cos(kTwoPi * cycles * kLanes);
      rotation_im_[t] = std::sin(kTwoPi * cycles * kLanes);
      for (int i = 0; i < kLanes; i++) {
        const int k = i % kSubadcs;
        const double angle = kTwoPi * cycles * (i + skew[k]) + phase[t];
        const double scale = amplitude * (1.0 + gain[k]);
        lane_re_[t][i] = scale * std::cos(angle);
        lane_im_[t][i] = scale * std::sin(angle);
      }
    }
  }

  // Sample 16 b + i is the sum over tones of Im(lane constant x exp(j 2 pi f 16 b)). The beat
  // phasor of each tone advances by one complex product per beat and is set again from the
  // exact phase every record, with the bin part b x bin / 1024 reduced in integers.
  void analog(uint64_t b, double* value) {
    if (b != phasor_beat_ || b % kRecordBeats == 0) {
      for (int t = 0; t < kTones; t++) {
        const uint64_t whole =
            (b % kRecordBeats) * static_cast<uint64_t>(tone_bin[t]) % kRecordBeats;
        const double drift = static_cast<double>(b) * detune[t] / kRecordBeats;
        const double turns = static_cast<double>(whole) / kRecordBeats + drift - std::floor(drift);
        phasor_re_[t] = std::cos(kTwoPi * turns);
        phasor_im_[t] = std::sin(kTwoPi * turns);
      }
    }
    for (int i = 0; i < kLanes; i++) value[i] = offset[i % kSubadcs];
    for (int t = 0; t < kTones; t++) {
      const double re = phasor_re_[t];
      const double im = phasor_im_[t];
      for (int i = 0; i < kLanes; i++) value[i] += lane_re_[t][i] * im + lane_im_[t][i] * re;
      phasor_re_[t] = re * rotation_re_[t] - im * rotation_im_[t];
      phasor_im_[t] = re * rotation_im_[t] + im * rotation_re_[t];
    }
    phasor_beat_ = b + 1;
  }

  Random random_;
  Random noise_;
  bool with_skew_;
  double lane_re_[kTones][kLanes];
  double lane_im_[kTones][kLanes];
  double running_detune_[kTones];
  double rotation_re_[kTones];
  double rotation_im_[kTones];
  double phasor_re_[kTones];
  double phasor_im_[kTones];
  uint64_t phasor_beat_ = ~0ull;
  std::vector<double> table_;
};

}  // namespace elb_spur

#endif
