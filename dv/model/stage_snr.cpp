#include "stage_snr.h"

#include <cmath>
#include <cstdio>

namespace kb {

namespace {

const double kPi = 3.141592653589793;

double decibels(double signal, double error) { return error > 0 ? 10 * std::log10(signal / error) : 99; }

}  // namespace

// least-squares complex gain of y on d, the error scaled by n / (n - 1) for the fitted gain
void StageSnr::fit(const std::vector<Complex>& y, const std::vector<Complex>& d, Sums& sums, Complex* gain) {
  const size_t n = y.size();
  if (n < 2) return;
  Complex cross;
  double power = 0;
  for (size_t i = 0; i < n; i++) {
    cross += y[i] * std::conj(d[i]);
    power += std::norm(d[i]);
  }
  const Complex g = cross / power;
  double error = 0;
  for (size_t i = 0; i < n; i++) error += std::norm(y[i] - g * d[i]);
  sums.signal += std::norm(g) * power;
  sums.error += error * double(n) / double(n - 1);
  if (gain) *gain = g;
}

void StageSnr::word(const BackWord& fs_word, const BackWord& cpr_word, const CarrierPhase& phase) {
  if (cpr_word.sof) close();
  open_ = true;
  for (int pol = 0; pol < 2; pol++) {
    const std::vector<IQ>& before = pol ? fs_word.y : fs_word.x;
    const std::vector<IQ>& after = pol ? cpr_word.y : cpr_word.x;
    const std::vector<uint16_t>& nco = pol ? cpr_word.nco_y : cpr_word.nco_x;
    std::vector<Complex> eq, fr, cpr, ref;
    for (size_t i = 0; i < after.size(); i++) {
      if (cpr_word.tag[i] == TAG_TRAIN) continue;
      const Complex y(before[i].re, before[i].im);
      const Complex z(after[i].re, after[i].im);
      IQ decided;
      if (cpr_word.tag[i] == TAG_PAYLOAD) {
        decided = phase.decision(after[i], false);
      } else {
        const uint8_t ref = pol ? cpr_word.ref_y[i] : cpr_word.ref_x[i];
        decided = IQ{(ref & 1) ? -362 : 362, (ref & 2) ? -362 : 362};
      }
      const Complex d(decided.re, decided.im);
      eq.push_back(y);
      fr.push_back(y * std::polar(1.0, -2 * kPi * nco[i] / 65536.0));
      cpr.push_back(z);
      ref.push_back(d);
    }
    if (eq.size() < 2) continue;
    fit(eq, ref, equalizer_word_);
    fit(fr, ref, frequency_word_);
    Complex gain;
    fit(cpr, ref, phase_word_, &gain);
    const double angle = std::arg(gain) * 180 / kPi;
    phase_sum_ += angle;
    phase_square_ += angle * angle;
    phase_words_++;
    frame_.symbols += int64_t(eq.size());
    frequency_all_[pol].insert(frequency_all_[pol].end(), fr.begin(), fr.end());
    phase_all_[pol].insert(phase_all_[pol].end(), cpr.begin(), cpr.end());
    reference_all_[pol].insert(reference_all_[pol].end(), ref.begin(), ref.end());
  }
}

void StageSnr::close() {
  if (!open_) return;
  open_ = false;
  Sums frequency_frame, phase_frame;
  for (int pol = 0; pol < 2; pol++) {
    fit(frequency_all_[pol], reference_all_[pol], frequency_frame);
    fit(phase_all_[pol], reference_all_[pol], phase_frame);
    frequency_all_[pol].clear();
    phase_all_[pol].clear();
    reference_all_[pol].clear();
  }
  frame_.equalizer_word_db = decibels(equalizer_word_.signal, equalizer_word_.error);
  frame_.frequency_word_db = decibels(frequency_word_.signal, frequency_word_.error);
  frame_.phase_word_db = decibels(phase_word_.signal, phase_word_.error);
  frame_.frequency_frame_db = decibels(frequency_frame.signal, frequency_frame.error);
  frame_.phase_frame_db = decibels(phase_frame.signal, phase_frame.error);
  if (phase_words_) {
    frame_.phase_mean_deg = phase_sum_ / phase_words_;
    frame_.phase_rms_deg = std::sqrt(phase_square_ / phase_words_);
  }
  frames_.push_back(frame_);
  frame_ = StageFrame();
  equalizer_word_ = frequency_word_ = phase_word_ = Sums();
  phase_sum_ = phase_square_ = 0;
  phase_words_ = 0;
}

void print_stages(const std::vector<StageFrame>& frames) {
  for (size_t f = 0; f < frames.size(); f++) {
    const StageFrame& s = frames[f];
    std::printf("  superframe %zu, %lld symbols: equalizer %.2f dB, frequency %.2f dB (%.2f dB over the superframe), "
                "phase search %.2f dB (%.2f dB per word), search phase error mean %+.2f rms %.2f deg\n",
                f, (long long)s.symbols, s.equalizer_word_db, s.frequency_word_db, s.frequency_frame_db,
                s.phase_frame_db, s.phase_word_db, s.phase_mean_deg, s.phase_rms_deg);
  }
}

}  // namespace kb
