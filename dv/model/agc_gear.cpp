#include <algorithm>
#include <cmath>
#include <cstdio>
#include <cstdlib>
#include <random>
#include <vector>

#include "rx_front.h"

using namespace kb::front;

namespace {

// words from the end of the gear to the tone windows of the two sign trials at CD_SETTLE = 8,
// with the 158 clocks of a new coefficient set between the trials at the small build
const int kWindowLength = 256;
const int kFirstWindow = 256;
const int kSecondWindow = 512 + 158 + 256;
// the settled gain is the mean over these words
const int kSettledStart = 6000;
const int kSettledWords = 8192;

struct Outcome {
  double end[2];
  double first[2];
  double second[2];
};

// powers that the agc gain gives against the settled gain, so that the noise of the samples stays out
Outcome run(int syms, double rms, int gear, uint64_t seed) {
  Conditioner ic(syms);
  ic.set_gear(gear);
  Conditioner::Config config;
  std::mt19937_64 rng(seed);
  std::normal_distribution<double> normal(0, rms);
  const int samples = 2 * syms;
  const int ready_word = (gear ? gear : Conditioner::kGearWords) + (syms == 32 ? 10 : 11);
  const int words = kSettledStart + kSettledWords;
  std::vector<int8_t> lanes[4];
  for (auto& lane : lanes) lane.resize(samples);
  Outcome o{};
  double settled[2] = {0, 0};
  Cvec x, y;
  for (int w = 0; w < words; w++) {
    for (auto& lane : lanes)
      for (int n = 0; n < samples; n++) lane[n] = int8_t(std::max(-128.0, std::min(127.0, std::round(normal(rng)))));
    const int8_t* ptr[4] = {lanes[0].data(), lanes[1].data(), lanes[2].data(), lanes[3].data()};
    ic.word(config, ptr, x, y);
    const int after = w - ready_word;
    for (int p = 0; p < 2; p++) {
      const double g = ic.gain(p);
      if (after == 0) o.end[p] = g;
      if (after >= kFirstWindow && after < kFirstWindow + kWindowLength) o.first[p] += g / kWindowLength;
      if (after >= kSecondWindow && after < kSecondWindow + kWindowLength) o.second[p] += g / kWindowLength;
      if (w >= kSettledStart) settled[p] += g / kSettledWords;
    }
  }
  for (int p = 0; p < 2; p++) {
    o.end[p] = std::pow(o.end[p] / settled[p], 2);
    o.first[p] = std::pow(o.first[p] / settled[p], 2);
    o.second[p] = std::pow(o.second[p] / settled[p], 2);
  }
  return o;
}

}  // namespace

// output power of the conditioner at the end of the agc gear and over the tone windows of the two
// sign trials that follow it, on Gaussian lanes at each level, as the square of the gain against its
// settled mean
int main(int argc, char** argv) {
  const int gear = argc > 1 ? std::atoi(argv[1]) : Conditioner::kGearWords;
  const int seeds = argc > 2 ? std::atoi(argv[2]) : 8;
  const double levels[] = {0.5, 1, 2, 4, 8, 12, 24, 36, 60, 96, 128};
  for (int syms : {32, 128}) {
    for (double rms : levels) {
      double end = 0, first = 0, drift = 0;
      for (int s = 1; s <= seeds; s++) {
        const Outcome o = run(syms, rms, gear, uint64_t(s));
        for (int p = 0; p < 2; p++) {
          end = std::max(end, std::fabs(o.end[p] - 1));
          first = std::max(first, std::fabs(o.first[p] - 1));
        }
        // the determinant of the tone matrix goes with the product of the two powers
        drift = std::max(drift, std::fabs(o.second[0] * o.second[1] / (o.first[0] * o.first[1]) - 1));
      }
      std::printf("S %3d gear %3d, %5.1f LSB rms: largest |P - 1| %.4f when the gear ends, %.4f over the first "
                  "tone window, largest change of Px Py to the second window %.4f\n",
                  syms, gear, rms, end, first, drift);
    }
  }
  return 0;
}
