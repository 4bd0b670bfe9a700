#pragma once

#include <complex>
#include <cstdint>
#include <vector>

#include "rx_back.h"

namespace kb {

// signal to noise ratio of one superframe at the unit boundaries of the back end, both polarizations
struct StageFrame {
  int64_t symbols = 0;
  // gain fitted per clock word, so a phase that is constant over the word costs nothing
  double equalizer_word_db = 0;
  double frequency_word_db = 0;
  // one gain over the superframe, so every phase error counts
  double frequency_frame_db = 0;
  double phase_frame_db = 0;
  double phase_word_db = 0;
  // phase of the per-word gain after the phase search, mean and rms about zero, in degrees
  double phase_mean_deg = 0;
  double phase_rms_deg = 0;
};

// The reference of a payload symbol is the slicer decision on the phase search output, so the figures
// hold only where nearly every decision is right, as on the 30 dB links.
class StageSnr {
 public:
  // fs_word is the equalizer output that became cpr_word
  void word(const BackWord& fs_word, const BackWord& cpr_word, const CarrierPhase& phase);
  void close();
  const std::vector<StageFrame>& frames() const { return frames_; }

 private:
  typedef std::complex<double> Complex;
  struct Sums {
    double signal = 0;
    double error = 0;
  };
  void fit(const std::vector<Complex>& y, const std::vector<Complex>& d, Sums& sums, Complex* gain = nullptr);

  bool open_ = false;
  StageFrame frame_;
  Sums equalizer_word_, frequency_word_, phase_word_;
  // superframe fits need every symbol of the superframe, per polarization
  std::vector<Complex> frequency_all_[2], phase_all_[2], reference_all_[2];
  double phase_sum_ = 0, phase_square_ = 0;
  int64_t phase_words_ = 0;
  std::vector<StageFrame> frames_;
};

// one line per superframe of tracking
void print_stages(const std::vector<StageFrame>& frames);

}  // namespace kb
