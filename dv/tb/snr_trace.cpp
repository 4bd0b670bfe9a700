#include "snr_trace.h"

#include <algorithm>
#include <cmath>
#include <cstdio>
#include <type_traits>

#include "Vkb_rx.h"
#include "Vkb_rx___024root.h"
#include "kb_params.h"

#define FRONT(top, name) ((top)->rootp->kb_rx__DOT__u_probe_front__DOT__##name)
#define BACK(top, name) ((top)->rootp->kb_rx__DOT__u_probe_back__DOT__##name)

namespace kb {

namespace {

// symbols per phase block and per held-gain window, per polarization
const int kBlock = 64;
const int kWindow = 4096;
const double kUnit = 512.0;

// The matched filter on the two-sample streams needs a link without
// dispersion, DGD or polarization rotation to mean anything.
// span in symbols each side, delays per symbol, and one word in eight
const int kSpan = 32;
const int kPhases = 32;
const int kMatchedEvery = 8;
const double kRolloff = 0.1;

// clocks from the delay register to the interpolator output
const int kFarrowLatency = 5;

double rrc(double t, double beta) {
  const double pi = 3.141592653589793;
  if (std::fabs(t) < 1e-12) return 1.0 - beta + 4 * beta / pi;
  if (std::fabs(std::fabs(t) - 1 / (4 * beta)) < 1e-9)
    return beta / std::sqrt(2.0) * ((1 + 2 / pi) * std::sin(pi / (4 * beta)) + (1 - 2 / pi) * std::cos(pi / (4 * beta)));
  return (std::sin(pi * t * (1 - beta)) + 4 * beta * t * std::cos(pi * t * (1 + beta))) /
         (pi * t * (1 - (4 * beta * t) * (4 * beta * t)));
}

template <class Wide>
int64_t bits(const Wide& wide, int lsb, int width) {
  uint64_t value = 0;
  for (int bit = 0; bit < width;) {
    const int word = (lsb + bit) / 32;
    const int offset = (lsb + bit) % 32;
    const int take = std::min(32 - offset, width - bit);
    uint64_t chunk;
    if constexpr (std::is_integral<Wide>::value)
      chunk = uint64_t(wide) >> (32 * word);
    else
      chunk = wide[word];
    value |= ((chunk >> offset) & ((uint64_t(1) << take) - 1)) << bit;
    bit += take;
  }
  return int64_t(value);
}

// one {im, re} element in LSB
template <class Wide>
std::complex<double> element(const Wide& wide, int index, int part) {
  const uint64_t sign = uint64_t(1) << (part - 1);
  const int64_t re = int64_t(uint64_t(bits(wide, 2 * part * index, part)) ^ sign) - int64_t(sign);
  const int64_t im = int64_t(uint64_t(bits(wide, 2 * part * index + part, part)) ^ sign) - int64_t(sign);
  return std::complex<double>(double(re), double(im));
}

template <class Wide>
std::complex<double> symbol(const Wide& wide, int lane, int part) {
  return element(wide, lane, part) / kUnit;
}

double level(int format) {
  return format == vh::FMT_QAM64 ? std::sqrt(42.0) : format == vh::FMT_QAM16 ? std::sqrt(10.0) : std::sqrt(2.0);
}

double slice(double v, int format) {
  const int top = format == vh::FMT_QAM64 ? 7 : format == vh::FMT_QAM16 ? 3 : 1;
  const double scaled = v * level(format);
  double d = 2 * std::floor(scaled / 2) + 1;
  d = std::max(-double(top), std::min(double(top), d));
  return d / level(format);
}

void add(SnrTrace::Figure& figure, double signal, double noise, int64_t count) {
  figure.signal += signal;
  figure.noise += noise;
  figure.symbols += count;
}

}  // namespace

double SnrTrace::Figure::db() const { return noise > 0 ? 10 * std::log10(signal / noise) : 99.0; }

SnrTrace::SnrTrace(int syms) : syms_(syms), inverse_(2 * syms, true) {
  for (const char* name : {"eq", "fs", "fr", "cpr", "eqf"}) {
    Boundary b;
    b.name = name;
    b.rotating = b.name == "eq" || b.name == "fs" || b.name == "eqf";
    boundaries_.push_back(b);
  }
  for (int point = 0; point < 2; point++) matched_[point].resize(kPhases);
  for (int phase = 0; phase < kPhases; phase++) {
    std::vector<double> taps(4 * kSpan + 1);
    for (int n = -2 * kSpan; n <= 2 * kSpan; n++) taps[n + 2 * kSpan] = rrc((n - 2.0 * phase / kPhases) / 2, kRolloff);
    taps_.push_back(taps);
  }
}

// the middle of three words through the filter, one output per symbol
template <class Wide>
void SnrTrace::matched(int point, const Wide& x, const Wide& y) {
  const int samples = 2 * syms_;
  for (int pol = 0; pol < 2; pol++) {
    std::vector<Complex>& h = history_[point][pol];
    if (int(h.size()) >= 3 * samples) h.erase(h.begin(), h.begin() + samples);
    for (int i = 0; i < samples; i++) h.push_back(symbol(pol ? y : x, i, 12));
  }
  if (words_[point]++ % kMatchedEvery || int(history_[point][0].size()) < 3 * samples) return;
  for (int phase = 0; phase < kPhases; phase++) {
    const std::vector<double>& taps = taps_[phase];
    for (int pol = 0; pol < 2; pol++) {
      const std::vector<Complex>& h = history_[point][pol];
      for (int m = 0; m < syms_; m++) {
        const int centre = samples + 2 * m;
        Complex sum = 0;
        for (int n = -2 * kSpan; n <= 2 * kSpan; n++) {
          const int at = centre - n;
          if (at >= 0 && at < int(h.size())) sum += taps[n + 2 * kSpan] * h[at];
        }
        take(matched_[point][phase], pol, sum, vh::TAG_PAYLOAD, 0);
      }
    }
  }
}

SnrTrace::Complex SnrTrace::decide(const Complex& value) const {
  return Complex(slice(value.real(), format_), slice(value.imag(), format_));
}

void SnrTrace::take(Boundary& boundary, int pol, const Complex& value, int tag, int ref) {
  Window& w = boundary.window[pol];
  w.values.push_back(value);
  w.known.push_back(tag == vh::TAG_PAYLOAD ? Complex()
                                           : Complex((ref & 1) ? -1.0 : 1.0, (ref & 2) ? -1.0 : 1.0));
  boundary.power += std::norm(value);
  boundary.power_count++;
  if (int(w.values.size()) == kWindow) {
    if (boundary.rotating) derotate(w);
    fit_blocks(boundary, pol);
    fit_window(boundary, pol);
    w.values.clear();
    w.known.clear();
  }
}

// The carrier offset is taken from the fourth power of the symbol-to-symbol
// rotation, which holds up to an eighth of a turn per symbol (1.5 GHz at the small build).
void SnrTrace::derotate(Window& window) {
  std::vector<Complex>& r = window.values;
  Complex turn = 0;
  for (size_t i = 1; i < r.size(); i++) {
    const Complex step = r[i] * std::conj(r[i - 1]);
    turn += (step * step) * (step * step);
  }
  const double omega = std::arg(turn) / 4;
  for (size_t i = 0; i < r.size(); i++) r[i] *= std::polar(1.0, -omega * double(i));
}

// a fourth-power phase and the block power give first decisions, then the
// gain is fitted and the decisions are taken again through it
void SnrTrace::fit_blocks(Boundary& boundary, int pol) {
  const std::vector<Complex>& r = boundary.window[pol].values;
  for (size_t start = 0; start + kBlock <= r.size(); start += kBlock) {
    Complex fourth = 0;
    double power = 0;
    for (int i = 0; i < kBlock; i++) {
      const Complex v = r[start + i];
      fourth += (v * v) * (v * v);
      power += std::norm(v);
    }
    if (power <= 0) continue;
    Complex gain = std::polar(std::sqrt(power / kBlock), std::arg(-fourth) / 4);
    std::vector<Complex> d(kBlock);
    for (int pass = 0; pass < 2; pass++) {
      Complex cross = 0;
      double reference = 0;
      for (int i = 0; i < kBlock; i++) {
        d[i] = decide(r[start + i] / gain);
        cross += r[start + i] * std::conj(d[i]);
        reference += std::norm(d[i]);
      }
      gain = cross / reference;
    }
    double signal = 0;
    double noise = 0;
    for (int i = 0; i < kBlock; i++) {
      signal += std::norm(gain * d[i]);
      noise += std::norm(r[start + i] - gain * d[i]);
    }
    add(boundary.block[pol], signal, noise, kBlock);
  }
}

// one gain over the window, so a phase error left by the recovery counts as noise
void SnrTrace::fit_window(Boundary& boundary, int pol) {
  const Window& w = boundary.window[pol];
  double power = 0;
  for (const Complex& v : w.values) power += std::norm(v);
  if (power <= 0) return;
  Complex gain = std::sqrt(power / w.values.size());
  std::vector<Complex> d(w.values.size());
  for (int pass = 0; pass < 2; pass++) {
    Complex cross = 0;
    double reference = 0;
    for (size_t i = 0; i < d.size(); i++) {
      d[i] = decide(w.values[i] / gain);
      cross += w.values[i] * std::conj(d[i]);
      reference += std::norm(d[i]);
    }
    gain = cross / reference;
  }
  double signal = 0;
  double noise = 0;
  for (size_t i = 0; i < d.size(); i++) {
    signal += std::norm(gain * d[i]);
    noise += std::norm(w.values[i] - gain * d[i]);
  }
  add(boundary.held[pol], signal, noise, int64_t(d.size()));

  // known symbols against their sent values
  Complex cross = 0;
  double reference = 0;
  int64_t count = 0;
  for (size_t i = 0; i < d.size(); i++) {
    if (w.known[i] == Complex()) continue;
    cross += w.values[i] * std::conj(w.known[i]);
    reference += std::norm(w.known[i]);
    count++;
  }
  if (!count) return;
  const Complex pilot_gain = cross / reference;
  signal = 0;
  noise = 0;
  for (size_t i = 0; i < d.size(); i++) {
    if (w.known[i] == Complex()) continue;
    signal += std::norm(pilot_gain * w.known[i]);
    noise += std::norm(w.values[i] - pilot_gain * w.known[i]);
  }
  add(boundary.pilot[pol], signal, noise, count);
}

void SnrTrace::sample(Vkb_rx* top, uint64_t cycle) {
  (void)cycle;
  top_ = top;
  if (!FRONT(top, core_rst_n)) {
    delay_.clear();
    for (Boundary& b : boundaries_)
      for (Window& w : b.window) {
        w.values.clear();
        w.known.clear();
      }
    return;
  }
  format_ = BACK(top, cfg_format);

  // The drift is taken at the ADC and not aligned to the word, which moves the mean
  // by the conditioner latency times the drift rate and leaves the spread alone.
  delay_.push_back(int16_t(FRONT(top, tr_farrow_mu)));
  if (int(delay_.size()) > kFarrowLatency + 1) delay_.pop_front();
  if (FRONT(top, tr_valid) && int(delay_.size()) > kFarrowLatency) {
    const double error = drift_ - delay_.front() / 16384.0;
    timing_sum_ += error;
    timing_square_ += error * error;
    timing_count_++;
  }

  // sample power at two samples per symbol
  if (FRONT(top, ic_valid)) matched(0, FRONT(top, ic_x), FRONT(top, ic_y));
  if (FRONT(top, tr_valid)) matched(1, FRONT(top, tr_x), FRONT(top, tr_y));
  if (FRONT(top, ic_valid))
    for (int i = 0; i < 2 * syms_; i++) {
      front_power_[0] += std::norm(symbol(FRONT(top, ic_x), i, 12)) + std::norm(symbol(FRONT(top, ic_y), i, 12));
      front_count_[0] += 2;
    }
  if (FRONT(top, tr_valid))
    for (int i = 0; i < 2 * syms_; i++) {
      front_power_[1] += std::norm(symbol(FRONT(top, tr_x), i, 12)) + std::norm(symbol(FRONT(top, tr_y), i, 12));
      front_count_[1] += 2;
    }

  if (FRONT(top, cd_valid)) float_equalizer(top);

  if (FRONT(top, eq_valid))
    for (int i = 0; i < syms_; i++) {
      take(boundaries_[0], 0, symbol(FRONT(top, eq_x), i, 12), vh::TAG_PAYLOAD, 0);
      take(boundaries_[0], 1, symbol(FRONT(top, eq_y), i, 12), vh::TAG_PAYLOAD, 0);
    }
  if (BACK(top, fs_valid))
    for (int i = 0; i < syms_; i++) {
      const int tag = int(bits(BACK(top, fs_tag), 2 * i, 2));
      take(boundaries_[1], 0, symbol(BACK(top, fs_x), i, 12), tag, int(bits(BACK(top, fs_ref_x), 2 * i, 2)));
      take(boundaries_[1], 1, symbol(BACK(top, fs_y), i, 12), tag, int(bits(BACK(top, fs_ref_y), 2 * i, 2)));
    }
  if (BACK(top, fr_valid))
    for (int i = 0; i < syms_; i++) {
      const int tag = int(bits(BACK(top, fr_tag), 2 * i, 2));
      take(boundaries_[2], 0, symbol(BACK(top, fr_x), i, 12), tag, int(bits(BACK(top, fr_ref_x), 2 * i, 2)));
      take(boundaries_[2], 1, symbol(BACK(top, fr_y), i, 12), tag, int(bits(BACK(top, fr_ref_y), 2 * i, 2)));
    }
  if (BACK(top, cpr_valid)) {
    for (int i = 0; i < syms_; i++) {
      const int tag = int(bits(BACK(top, cpr_tag), 2 * i, 2));
      take(boundaries_[3], 0, symbol(BACK(top, cpr_x), i, 12), tag, int(bits(BACK(top, cpr_ref_x), 2 * i, 2)));
      take(boundaries_[3], 1, symbol(BACK(top, cpr_y), i, 12), tag, int(bits(BACK(top, cpr_ref_y), 2 * i, 2)));
    }
    if (BACK(top, dm_snr)) {
      snr_sum_ += BACK(top, dm_snr);
      snr_count_++;
    }
  }
}

// the equalizer block in double precision on the observed spectra and
// coefficients, with the products, fold and transform unrounded
void SnrTrace::float_equalizer(Vkb_rx* top) {
  const int points = 4 * syms_;
  const int half = points / 2;
  std::vector<Complex> spectrum[2] = {std::vector<Complex>(points), std::vector<Complex>(points)};
  std::vector<Complex> w(4 * points);
  for (int k = 0; k < points; k++) {
    spectrum[0][k] = element(FRONT(top, cd_x), k, 16);
    spectrum[1][k] = element(FRONT(top, cd_y), k, 16);
  }
  for (int i = 0; i < 4 * points; i++) w[i] = element(FRONT(top, ea_w), i, 16);
  const unsigned scale = FRONT(top, cfg_fft_inv);
  for (int a = 0; a < 2; a++) {
    front::Dvec folded(half);
    for (int k = 0; k < half; k++) {
      Complex sum = 0;
      for (int b = 0; b < 2; b++)
        for (int image = 0; image < 2; image++) {
          const int bin = k + image * half;
          sum += w[(2 * a + b) * points + bin] * spectrum[b][bin];
        }
      folded[k] = sum / 8192.0;
    }
    front::Dvec time;
    inverse_.reference(folded, scale, time);
    for (int lane = 0; lane < syms_; lane++)
      take(boundaries_[4], a, time[syms_ / 2 + lane] / (4.0 * kUnit), vh::TAG_PAYLOAD, 0);
  }
}

void SnrTrace::adc_word(double drift) { drift_ = drift; }

double SnrTrace::snr_db(const std::string& boundary) const {
  for (const Boundary& b : boundaries_)
    if (b.name == boundary) {
      Figure both;
      for (const Figure& f : b.block) add(both, f.signal, f.noise, f.symbols);
      return both.db();
    }
  return 0;
}

void SnrTrace::report(const std::string& label) {
  std::printf("snr %s: ic power %.3f, tr power %.3f per sample\n", label.c_str(),
              front_count_[0] ? front_power_[0] / front_count_[0] : 0.0,
              front_count_[1] ? front_power_[1] / front_count_[1] : 0.0);
  std::printf("snr %s: %-4s %-4s %10s %10s %10s %10s %10s\n", label.c_str(), "unit", "pol", "symbols", "block dB",
              "held dB", "pilot dB", "power");
  for (Boundary& b : boundaries_) {
    for (int pol = 0; pol < 2; pol++)
      std::printf("snr %s: %-4s %-4s %10lld %10.2f %10.2f %10.2f %10.3f\n", label.c_str(), b.name.c_str(),
                  pol ? "y" : "x", (long long)b.block[pol].symbols, b.block[pol].db(), b.held[pol].db(),
                  b.pilot[pol].symbols ? b.pilot[pol].db() : 0.0,
                  b.power_count ? b.power / b.power_count : 0.0);
    for (int pol = 0; pol < 2; pol++) {
      b.block[pol] = Figure();
      b.held[pol] = Figure();
      b.pilot[pol] = Figure();
    }
    b.power = 0;
    b.power_count = 0;
  }
  for (int point = 0; point < 2; point++) {
    int best = 0;
    for (int phase = 1; phase < kPhases; phase++)
      if (matched_[point][phase].block[0].db() > matched_[point][best].block[0].db()) best = phase;

    // The grid alone leaves up to a 64th of a symbol of delay error, which reads as
    // noise near 30 dB, so a parabola through the best delay and its neighbours
    // gives the noise at the fitted delay.
    for (int pol = 0; pol < 2; pol++) {
      const Boundary& b = matched_[point][best];
      double ratio[3];
      for (int i = 0; i < 3; i++) {
        const Figure& f = matched_[point][(best + i - 1 + kPhases) % kPhases].block[pol];
        ratio[i] = f.signal > 0 ? f.noise / f.signal : 0;
      }
      const double curve = ratio[0] - 2 * ratio[1] + ratio[2];
      double offset = 0;
      double floor = ratio[1];
      if (curve > 0) {
        offset = std::max(-0.5, std::min(0.5, (ratio[0] - ratio[2]) / (2 * curve)));
        floor = ratio[1] - curve * offset * offset / 2;
      }
      std::printf("snr %s: %-4s %-4s %10lld %10.2f %10.2f %10s %10.3f  matched filter, delay %.1f/%d symbol\n",
                  label.c_str(), point ? "tr" : "ic", pol ? "y" : "x", (long long)b.block[pol].symbols,
                  floor > 0 ? -10 * std::log10(floor) : 99.0, b.held[pol].db(), "",
                  b.power_count ? b.power / b.power_count : 0.0, best + offset, kPhases);
    }
    for (int phase = 0; phase < kPhases; phase++) {
      Boundary& b = matched_[point][phase];
      for (int pol = 0; pol < 2; pol++) b.block[pol] = b.held[pol] = b.pilot[pol] = Figure();
      b.power = 0;
      b.power_count = 0;
    }
  }
  // coefficient movement since the last report
  if (top_) {
    const int count = 16 * syms_;
    std::vector<Complex> w(count);
    double total = 0;
    double moved = 0;
    for (int i = 0; i < count; i++) {
      w[i] = element(FRONT(top_, ea_w), i, 16);
      total += std::norm(w[i]);
      if (int(last_w_.size()) == count) moved += std::norm(w[i] - last_w_[i]);
    }
    if (int(last_w_.size()) == count && total > 0) {
      std::printf("snr %s: coefficients moved by %.2f dB of their power\n", label.c_str(),
                  10 * std::log10(moved / total + 1e-30));
      // where the movement of each set lies in time, and its mean
      const int points = 4 * syms_;
      for (int set = 0; set < 4; set++) {
        std::vector<Complex> taps(points);
        Complex mean = 0;
        for (int k = 0; k < points; k++) mean += (w[set * points + k] - last_w_[set * points + k]) / double(points);
        for (int n = 0; n < points; n++)
          for (int k = 0; k < points; k++)
            taps[n] += (w[set * points + k] - last_w_[set * points + k]) *
                       std::polar(1.0 / points, 2 * 3.141592653589793 * k * n / points);
        std::string text;
        std::vector<int> order(points);
        for (int n = 0; n < points; n++) order[n] = n;
        std::sort(order.begin(), order.end(), [&](int a, int b) { return std::norm(taps[a]) > std::norm(taps[b]); });
        for (int i = 0; i < 6; i++) {
          char item[64];
          const int n = order[i] < points / 2 ? order[i] : order[i] - points;
          std::snprintf(item, sizeof item, " %d:(%.1f,%.1f)", n, taps[order[i]].real(), taps[order[i]].imag());
          text += item;
        }
        std::printf("snr %s: set %d moved, mean bin (%.1f,%.1f) LSB, largest taps in LSB%s\n", label.c_str(), set,
                    mean.real(), mean.imag(), text.c_str());
      }
    }
    last_w_ = w;
  }
  if (timing_count_) {
    const double mean = timing_sum_ / timing_count_;
    const double spread = std::sqrt(std::max(0.0, timing_square_ / timing_count_ - mean * mean));
    std::printf("snr %s: timing error rms %.4f sample over %lld words\n", label.c_str(), spread,
                (long long)timing_count_);
  }
  timing_sum_ = 0;
  timing_square_ = 0;
  timing_count_ = 0;
  const double noise = snr_count_ ? double(snr_sum_) / snr_count_ : 0;
  std::printf("snr %s: dm pilot estimate %.2f dB\n", label.c_str(), noise > 0 ? 10 * std::log10(65536.0 / noise) : 0.0);
  snr_sum_ = 0;
  snr_count_ = 0;
  for (int i = 0; i < 2; i++) {
    front_power_[i] = 0;
    front_count_[i] = 0;
  }
  std::fflush(stdout);
}

}  // namespace kb
