#include <algorithm>
#include <cmath>
#include <cstdio>
#include <cstdlib>
#include <string>
#include <vector>

#include "channel.h"
#include "rx_front.h"

using namespace kb;
using namespace kb::front;

namespace {

const int kSynthLag = 64;
const int kSynthPeriod = 16;
const unsigned kForwardScale = 0x0AA;
const int64_t kToneMin = 256;
const int kSettleBlocks = 2048;
const int kFinalBlocks = 8192;
const double kWordPerPpm = 4294.967296;
const size_t kMeanBlocks = 4096;

struct Scenario {
  const char* name;
  double esn0_db;
  double cd_psnm;
  double dgd_symbols;
  double fo_hz;
  double sco_ppm;
  bool signal;
};

struct Outcome {
  int64_t lock_block = -1;
  int64_t locked_blocks = 0;
  int64_t final_locked = 0;
  double final_offset_ppm = 0;
  double word_rms_ppm = 0;
  double word_largest_ppm = 0;
  double mean_largest_ppm = 0;
  double coherent_ratio = 0;
  double jitter = 0;
  double gain = 0;
};

// build, loop delay, gains and normalization of the runs, the small build as built unless changed
struct Settings {
  int syms = 32;
  // 0 for the delay of the build as built
  int delay = 0;
  TimingLoop::Config config;
  TimingLoop::Normalization normalization = TimingLoop::Normalization::table;
  double sco_ppm = 0;
  bool sco_set = false;
};

int64_t clamp(int64_t value, int64_t low, int64_t high) { return std::min(std::max(value, low), high); }

// outer loop of kb_tr_loop on the integrator of the inner loop, shifted by log2(S / 32) more
struct SynthLoop {
  int64_t wi = 0;
  int64_t word = 0;
  int period = 0;

  void block(const TimingLoop::Config& config, int shift, int64_t t) {
    const int wi_frac = 16 + shift;
    const int64_t wi_max = (int64_t(1) << (23 + wi_frac)) - 1;
    const int64_t word_max = (int64_t(1) << 23) - 1;
    wi = clamp(wi + ((t << wi_frac) >> (config.syn_ki + 12 + shift)), -wi_max - 1, wi_max);
    const int64_t w = clamp((t >> (config.syn_kp + 2 + shift)) + (wi >> wi_frac), -word_max - 1, word_max);
    if (++period == kSynthPeriod) {
      period = 0;
      word = w;
    }
  }
};

// cold start with the timing loop enabled once the conditioner and the tone average have settled
Outcome run(const Settings& settings, const Scenario& scenario, uint64_t seed, int blocks) {
  const int syms = settings.syms;
  const int shift = syms == 128 ? 2 : 0;
  const int delay = settings.delay ? settings.delay : syms == 128 ? 35 : 30;
  FrameConfig frame;
  frame.syms = syms;
  ChannelConfig channel;
  channel.baud = syms * 384e6;
  channel.seed = seed;
  channel.esn0_db = scenario.signal ? scenario.esn0_db : -40;
  channel.cd_psnm = scenario.cd_psnm;
  channel.dgd_symbols = scenario.dgd_symbols;
  channel.fo_hz = scenario.fo_hz;
  channel.sco_ppm = settings.sco_set && scenario.signal ? settings.sco_ppm : scenario.sco_ppm;
  Transmitter tx(frame, seed);
  Channel ch(channel, tx);

  Conditioner conditioner(syms);
  Interpolator farrow(syms);
  Dispersion dispersion(syms);
  dispersion.set_coefficients(std::lround(scenario.cd_psnm), false);
  TimingLoop loop(syms);
  loop.set_normalization(settings.normalization);
  TimingLoop::Config config = settings.config;
  SynthLoop synth;
  Conditioner::Config ic;
  std::vector<int64_t> errors;
  double synth_lag = 0;
  std::vector<int8_t> lane_data[4];
  for (auto& l : lane_data) l.resize(2 * syms);
  int8_t* lanes[4] = {lane_data[0].data(), lane_data[1].data(), lane_data[2].data(), lane_data[3].data()};
  const double target = -channel.sco_ppm / (1 + channel.sco_ppm * 1e-6) * kWordPerPpm;

  // timing error, the drift of the ADC clock less the interpolator delay, over the last blocks
  double drift = 0;
  double error_sum = 0;
  double error_square = 0;
  std::vector<double> offsets;

  Outcome outcome;
  for (int clock = 0; clock < kSettleBlocks + blocks; clock++) {
    config.enable = clock >= kSettleBlocks;
    synth_lag += (1 - std::exp(-1.0 / kSynthLag)) * (double(synth.word) - synth_lag);
    drift = ch.time() / 2 - 2.0 * syms * clock;
    ch.adc_word(syms, synth_lag, lanes);

    Cvec x, y, ix, iy, sx, sy, cx, cy;
    conditioner.word(ic, lanes, x, y);
    const double timing_error = drift - loop.farrow_mu() / 16384.0;
    farrow.word(loop.farrow_mu(), x, y, ix, iy, nullptr);
    if (!dispersion.word(kForwardScale, ix, iy, sx, sy, nullptr)) continue;
    dispersion.multiply(sx, cx, nullptr);
    dispersion.multiply(sy, cy, nullptr);

    // the error of a block reaches the delay register one loop delay later
    const int64_t error = loop.error(cx, cy);
    loop.qualify(config.enable, kToneMin, loop.lock_input(error));
    errors.push_back(error);
    const int64_t t = loop.integrator();
    if (config.enable && errors.size() >= size_t(delay)) {
      loop.step(config, errors[errors.size() - delay]);
      synth.block(config, shift, t);
    } else {
      loop.disable();
      synth = SynthLoop();
    }
    if (!config.enable) continue;

    const int64_t block = clock - kSettleBlocks;
    if (loop.lock() && outcome.lock_block < 0) outcome.lock_block = block;
    outcome.locked_blocks += loop.lock();
    if (block >= blocks - kFinalBlocks) {
      outcome.final_locked += loop.lock();
      const double offset = (synth.word - target) / kWordPerPpm;
      outcome.final_offset_ppm += offset;
      outcome.word_rms_ppm += offset * offset;
      outcome.word_largest_ppm = std::max(outcome.word_largest_ppm, std::fabs(offset));
      offsets.push_back(offset);
      error_sum += timing_error;
      error_square += timing_error * timing_error;
      outcome.gain += loop.gain();
    }
  }
  outcome.final_offset_ppm = std::fabs(outcome.final_offset_ppm) / kFinalBlocks;
  outcome.gain /= kFinalBlocks;
  outcome.word_rms_ppm = std::sqrt(outcome.word_rms_ppm / kFinalBlocks);
  // every window of kMeanBlocks that starts on a multiple of 64 blocks
  for (size_t start = 0; start + kMeanBlocks <= offsets.size(); start += 64) {
    double sum = 0;
    for (size_t i = start; i < start + kMeanBlocks; i++) sum += offsets[i];
    outcome.mean_largest_ppm = std::max(outcome.mean_largest_ppm, std::fabs(sum / kMeanBlocks));
  }
  const double mean = error_sum / kFinalBlocks;
  outcome.jitter = std::sqrt(std::max(0.0, error_square / kFinalBlocks - mean * mean));
  if (loop.average() > 0) outcome.coherent_ratio = double(loop.coherent_average()) / double(loop.average());
  return outcome;
}

}  // namespace

int main(int argc, char** argv) {
  const int trials = argc > 1 ? std::atoi(argv[1]) : 16;
  const int blocks = argc > 2 ? std::atoi(argv[2]) : 32768;
  Settings settings;
  for (int i = 3; i + 1 < argc; i += 2) {
    const std::string option = argv[i];
    const std::string value = argv[i + 1];
    if (option == "--norm" && value == "lead") settings.normalization = TimingLoop::Normalization::lead;
    else if (option == "--norm" && value == "table") settings.normalization = TimingLoop::Normalization::table;
    else if (option == "--norm" && value == "exact") settings.normalization = TimingLoop::Normalization::exact;
    else if (option == "--delay") settings.delay = std::atoi(value.c_str());
    else if (option == "--syms") settings.syms = std::atoi(value.c_str());
    else if (option == "--kp") settings.config.kp = unsigned(std::atoi(value.c_str()));
    else if (option == "--syn-kp") settings.config.syn_kp = unsigned(std::atoi(value.c_str()));
    else if (option == "--syn-ki") settings.config.syn_ki = unsigned(std::atoi(value.c_str()));
    else if (option == "--sco") {
      settings.sco_ppm = std::atof(value.c_str());
      settings.sco_set = true;
    } else {
      std::printf("timing_lock [TRIALS [BLOCKS]] [--norm lead|table|exact] [--delay N] [--kp K] [--syn-kp K] "
                  "[--syn-ki K] [--sco PPM] [--syms 32|128]\n");
      return 2;
    }
  }
  if (argc > 3 && argc % 2 == 0) {
    std::printf("timing_lock: option without a value\n");
    return 2;
  }

  const Scenario scenarios[] = {
      {"9 dB", 9, 5000, 2, 2.0e9, 20, true},           {"14 dB", 14, 1000, 0.5, 0.5e9, 5, true},
      {"7 dB", 7, 5000, 2, 2.0e9, 20, true},           {"9 dB 50 ppm", 9, 12000, 2, -2.5e9, 50, true},
      {"30 dB 12000", 30, 12000, 0, 0, 0, true},       {"12 dB", 12, 2000, 1, 1.0e9, 10, true},
      {"noise only", 0, 5000, 0, 0, 20, false},
  };

  std::printf("%-12s %9s %9s %13s %13s %13s %11s %13s %11s %11s\n", "scenario", "converged", "locked", "median lock",
              "worst lock", "missed lock", "false lock", "jitter rms", "word rms", "mean worst");
  int failures = 0;
  for (const Scenario& s : scenarios) {
    int converged = 0;
    int locked = 0;
    int64_t missed = 0;
    int64_t false_blocks = 0;
    int false_trials = 0;
    std::vector<int64_t> times;
    int astray = 0;
    double jitter_square = 0;
    double word_square = 0;
    double mean_worst = 0;
    for (int trial = 0; trial < trials; trial++) {
      const Outcome o = run(settings, s, 1 + 1000 * uint64_t(trial), blocks);
      if (o.lock_block >= 0) {
        locked++;
        times.push_back(o.lock_block);
      }

      // a run tracks when the synthesizer ends within 2 ppm of the clock offset, and has
      // gone astray when it ends more than 10 ppm off or there is no signal
      if (s.signal && o.final_offset_ppm < 2) {
        converged++;
        missed += kFinalBlocks - o.final_locked;
        jitter_square += o.jitter * o.jitter;
        word_square += o.word_rms_ppm * o.word_rms_ppm;
        mean_worst = std::max(mean_worst, o.mean_largest_ppm);
      } else if (!s.signal || o.final_offset_ppm > 10) {
        astray++;
        false_blocks += o.locked_blocks;
        false_trials += o.locked_blocks > 0;
      }
      std::printf("  trial %d: lock at %lld, final offset %.2f ppm, word rms %.2f, largest %.2f, largest mean %.2f ppm, "
                  "final locked %lld, coherent ratio %.3f, jitter %.4f, detector gain %.3f\n",
                  trial, (long long)o.lock_block, o.final_offset_ppm, o.word_rms_ppm, o.word_largest_ppm,
                  o.mean_largest_ppm, (long long)o.final_locked, o.coherent_ratio, o.jitter, o.gain);
    }
    std::sort(times.begin(), times.end());
    const long long median = times.empty() ? -1 : times[times.size() / 2];
    const long long worst = times.empty() ? -1 : times.back();
    const double missed_rate = converged ? double(missed) / (double(converged) * kFinalBlocks) : 0;
    const double false_rate = astray ? double(false_blocks) / (double(astray) * blocks) : 0;
    const double jitter = converged ? std::sqrt(jitter_square / converged) : 0;
    const double word_rms = converged ? std::sqrt(word_square / converged) : 0;
    std::printf("%-12s %6d/%-2d %6d/%-2d %13lld %13lld %13.4f %11.5f %13.4f %11.2f %11.2f\n", s.name, converged, trials,
                locked, trials, median, worst, missed_rate, false_rate, jitter, word_rms, mean_worst);

    // every converged loop is locked at the end, no block is locked without tracking, and the
    // synthesizer word averaged over 4096 blocks stays within 1 ppm of the offset
    if (missed_rate > 0.01 || false_trials || mean_worst > 1) failures++;
  }
  std::printf("%s timing_lock\n", failures ? "FAIL" : "PASS");
  return failures ? 1 : 0;
}
