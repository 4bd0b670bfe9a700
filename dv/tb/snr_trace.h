#pragma once

#include <complex>
#include <cstdint>
#include <deque>
#include <string>
#include <vector>

#include "rx_front.h"

class Vkb_rx;

namespace kb {

// signal to noise ratio of the symbol words at each unit boundary, against
// decisions on the words themselves after a complex gain fit per block
class SnrTrace {
 public:
  explicit SnrTrace(int syms);

  void sample(Vkb_rx* top, uint64_t cycle);
  // sampling time of an ADC word against the nominal clock, in samples
  void adc_word(double drift);
  // print the figures gathered since the last report and start again
  void report(const std::string& label);
  double snr_db(const std::string& boundary) const;

  struct Figure {
    double signal = 0;
    double noise = 0;
    int64_t symbols = 0;
    double db() const;
  };

 private:
  typedef std::complex<double> Complex;

  struct Window {
    std::vector<Complex> values;
    std::vector<Complex> known;
  };

  struct Boundary {
    std::string name;
    // ahead of the frequency recovery, so the window is derotated first
    bool rotating = false;
    Window window[2];
    Figure block[2];
    Figure held[2];
    Figure pilot[2];
    double power = 0;
    int64_t power_count = 0;
  };

  void take(Boundary& boundary, int pol, const Complex& value, int tag, int ref);
  static void derotate(Window& window);
  void fit_blocks(Boundary& boundary, int pol);
  void fit_window(Boundary& boundary, int pol);
  Complex decide(const Complex& value) const;
  void float_equalizer(Vkb_rx* top);
  template <class Wide>
  void matched(int point, const Wide& x, const Wide& y);

  int syms_;
  front::BlockFft inverse_;
  int format_ = 0;
  std::vector<Boundary> boundaries_;
  // matched filter at fractional delays on the ic and tr samples
  std::vector<Boundary> matched_[2];
  std::vector<std::vector<double>> taps_;
  std::vector<Complex> history_[2][2];
  int64_t words_[2] = {0, 0};
  Vkb_rx* top_ = nullptr;
  std::vector<Complex> last_w_;
  double front_power_[2] = {0, 0};
  int64_t front_count_[2] = {0, 0};
  double drift_ = 0;
  std::deque<int64_t> delay_;
  double timing_sum_ = 0;
  double timing_square_ = 0;
  int64_t timing_count_ = 0;
  int64_t snr_sum_ = 0;
  int64_t snr_count_ = 0;
};

}  // namespace kb
