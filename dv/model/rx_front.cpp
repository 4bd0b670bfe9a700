#include "rx_front.h"

#include <algorithm>
#include <cmath>
#include <cstdlib>

namespace kb {
namespace front {

static const double kPi = 3.14159265358979323846;
static const int64_t kCdBeta = 162411;
// constraint differences of this size or less carry only transform rounding
static const int64_t kConsDeadZone = 7;

static int log2_int(int value) {
  int bits = 0;
  while ((1 << bits) < value) bits++;
  return bits;
}

int64_t saturate(int64_t value, int width, bool* sat) {
  const int64_t high = (int64_t(1) << (width - 1)) - 1;
  const int64_t low = -(int64_t(1) << (width - 1));
  if (value > high || value < low) {
    if (sat) *sat = true;
    return value > high ? high : low;
  }
  return value;
}

int64_t round_sat(int64_t value, int shift, int width, bool* sat) {
  int64_t rounded = shift ? (value + (int64_t(1) << (shift - 1))) >> shift : value;
  return saturate(rounded, width, sat);
}

Cint cmul(const Cint& a, const Cint& b, int shift, int width, bool* sat) {
  Cint p;
  p.re = round_sat(a.re * b.re - a.im * b.im, shift, width, sat);
  p.im = round_sat(a.re * b.im + a.im * b.re, shift, width, sat);
  return p;
}

void lagrange_weights(int64_t mu, int frac_bits, int64_t weights[4]) {
  const int64_t one = int64_t(1) << frac_bits;
  const int64_t m2 = (mu * mu) >> frac_bits;
  const int64_t m6 = (mu * 10923) >> 16;
  const int64_t m36 = (m2 * m6) >> frac_bits;
  weights[0] = (m2 >> 1) - m36 - 2 * m6;
  weights[1] = 3 * m36 - m2 - (mu >> 1) + one;
  weights[2] = (m2 >> 1) + mu - 3 * m36;
  weights[3] = m36 - m6;
  for (int i = 0; i < 4; i++) weights[i] *= int64_t(1) << (14 - frac_bits);
}

BlockFft::BlockFft(int points, bool inverse) : points_(points), stages_(log2_int(points)), inverse_(inverse) {
  bit_reverse_.resize(points_);
  for (int k = 0; k < points_; k++) {
    int r = 0;
    for (int b = 0; b < stages_; b++)
      if (k >> b & 1) r |= 1 << (stages_ - 1 - b);
    bit_reverse_[k] = r;
  }

  // twiddle exponents after every odd stage whose span is 8 points or more
  twiddles_.resize(stages_);
  exponents_.resize(stages_);
  for (int s = 1; s < stages_; s += 2) {
    const int span = points_ >> (s - 1);
    if (span < 8) continue;
    twiddles_[s].resize(points_);
    exponents_[s].resize(points_);
    for (int p = 0; p < points_; p++) {
      const int q = p % span;
      const int h = q / (span / 2);
      const int t = (q % (span / 2)) / (span / 4);
      const int u = q % (span / 4);
      const int e = u * (h + 2 * t);
      exponents_[s][p] = e == 0 ? 0 : (e == span / 4 ? -1 : e);
      const double angle = 2 * kPi * double(e) * double(1 << (s - 1)) / points_;
      twiddles_[s][p].re = int64_t(std::floor(std::cos(angle) * 32768.0 + 0.5));
      twiddles_[s][p].im = int64_t(std::floor(-std::sin(angle) * 32768.0 + 0.5));
    }
  }
}

void BlockFft::run(const Cvec& in, unsigned scale, Cvec& out, bool* sat) const {
  Cvec data(in);
  if (inverse_)
    for (auto& v : data) std::swap(v.re, v.im);

  for (int s = 0; s < stages_; s++) {
    const int span = points_ >> s;
    const int half = span / 2;
    const bool halve = scale >> s & 1;
    auto finish = [&](int64_t v) { return saturate(halve ? (v >> 1) + (v & (v >> 1) & 1) : v, 16, sat); };
    for (int j = 0; j < points_ / 2; j++) {
      const int group = j / half;
      const int t = group * span + j % half;
      const int b = t + half;
      Cint v = data[b];
      if ((s & 1) && (group & 1)) v = Cint{data[b].im, -data[b].re};
      const Cint top = data[t];
      data[t] = Cint{finish(top.re + v.re), finish(top.im + v.im)};
      data[b] = Cint{finish(top.re - v.re), finish(top.im - v.im)};
    }

    if (exponents_[s].empty()) continue;
    for (int p = 0; p < points_; p++) {
      const int e = exponents_[s][p];
      if (e == 0) continue;
      if (e < 0) {
        data[p] = Cint{data[p].im, saturate(-data[p].re, 16, sat)};
        continue;
      }
      data[p] = cmul(data[p], twiddles_[s][p], 15, 16, sat);
    }
  }

  out.resize(points_);
  for (int k = 0; k < points_; k++) {
    out[k] = data[bit_reverse_[k]];
    if (inverse_) std::swap(out[k].re, out[k].im);
  }
}

void BlockFft::reference(const Dvec& in, unsigned scale, Dvec& out) const {
  Dvec data(points_);
  for (int n = 0; n < points_; n++)
    data[bit_reverse_[n]] = inverse_ ? std::complex<double>(in[n].imag(), in[n].real()) : in[n];

  // iterative radix-2 on bit-reversed input
  for (int len = 2; len <= points_; len <<= 1) {
    const std::complex<double> step = std::polar(1.0, -2 * kPi / len);
    for (int start = 0; start < points_; start += len) {
      std::complex<double> w = 1;
      for (int i = 0; i < len / 2; i++) {
        const std::complex<double> a = data[start + i];
        const std::complex<double> b = data[start + i + len / 2] * w;
        data[start + i] = a + b;
        data[start + i + len / 2] = a - b;
        w *= step;
      }
    }
  }

  int halvings = 0;
  for (int s = 0; s < stages_; s++) halvings += scale >> s & 1;
  const double gain = std::ldexp(1.0, -halvings);
  out.resize(points_);
  for (int k = 0; k < points_; k++) {
    const std::complex<double> v = data[k] * gain;
    out[k] = inverse_ ? std::complex<double>(v.imag(), v.real()) : v;
  }
}

Conditioner::Conditioner(int syms)
    : syms_(syms), log2_samples_(log2_int(2 * syms)), agc_delay_(syms == 32 ? 10 : 11) {
  reset();
}

void Conditioner::reset() {
  const int dc_delay = syms_ == 32 ? 5 : 6;
  const int agc_delay = agc_delay_;
  words_ = 0;
  for (int lane = 0; lane < 4; lane++) {
    history_[lane].assign(2 * syms_, 0);
    dc_[lane] = 0;
    dc_updates_[lane].assign(dc_delay - 1, 0);
  }
  for (int pol = 0; pol < 2; pol++) {
    pol_[pol] = Polarization();
    pol_updates_[pol].assign(agc_delay - 1, Polarization{0, 0, 0});
    gain_shifts_[pol].assign(agc_delay - 1, 0);
    gain_before_[pol] = pol_[pol].gain;
  }
}

void Conditioner::deskew(const Config& config, int lane, const int8_t* samples, std::vector<int64_t>& out) {
  const int samples_per_word = 2 * syms_;
  const int delay = (config.skew_int >> (4 * lane)) & 15;
  const int frac = (config.skew_frac >> (8 * lane)) & 255;
  int64_t weights[4];
  lagrange_weights(frac, 8, weights);

  std::vector<int64_t>& history = history_[lane];
  out.resize(samples_per_word);
  for (int n = 0; n < samples_per_word; n++) {
    int64_t sum = 0;
    for (int i = 0; i < 4; i++) {
      const int index = n - delay - i;
      const int64_t x = index >= 0 ? samples[index] : history[samples_per_word + index];
      sum += weights[i] * x;
    }
    out[n] = round_sat(sum, 10, 13);
  }
  for (int n = 0; n < samples_per_word; n++) history[n] = samples[n];
}

void Conditioner::polarization(const Config& config, int pol, const std::vector<int64_t>& vi,
                               const std::vector<int64_t>& vq, Cvec& out) {
  const int samples_per_word = 2 * syms_;
  Polarization& state = pol_[pol];
  out.resize(samples_per_word);
  int64_t power = 0;
  int64_t balance = 0;
  int64_t cross = 0;
  for (int n = 0; n < samples_per_word; n++) {
    const int64_t ai = round_sat(vi[n] * (state.gain >> kGainExtension), 8, 16);
    const int64_t aq = round_sat(vq[n] * (state.gain >> kGainExtension), 8, 16);
    const int64_t oi = round_sat(ai, 3, 12);
    const int64_t oq =
        round_sat((state.q_gain >> kGainExtension) * aq - (state.ortho >> kGainExtension) * ai, 18, 12);
    out[n] = Cint{oi, oq};
    power += oi * oi + oq * oq;
    balance += oi * oi - oq * oq;
    cross += oi * oq;
  }

  // loop errors and updates
  const int64_t unit = int64_t(samples_per_word) << 18;
  const int64_t error_power = saturate((unit - power) >> log2_samples_, 22);
  const int64_t error_balance = saturate(balance >> log2_samples_, 22);
  const int64_t error_cross = saturate(cross >> log2_samples_, 22);
  // agc gear, which never slows a loop programmed faster, and no agc update from the first word, whose
  // deskew history is not specified
  const int64_t update = words_ - 1;
  const unsigned gear_shift = update < std::min(kGearFastWords, gear_words_) ? kGearFastShift : kGearSlowShift;
  const unsigned agc_shift = update < gear_words_ ? std::min(gear_shift, config.agc_shift) : config.agc_shift;
  // the agc entry keeps its error and shift, because the design scales the error by the gain of the
  // clock before the update, which at one word a clock is the gain before the previous update
  Polarization step;
  step.gain = words_ == 0 ? 0 : error_power;
  step.q_gain = ((state.q_gain >> kGainExtension) * error_balance) >> (18 - kGainExtension + config.gs_shift);
  step.ortho = (error_cross << kGainExtension) >> (2 + config.gs_shift);

  // the i/q loops close one word sooner than the agc
  pol_updates_[pol].push_back(step);
  gain_shifts_[pol].push_back(agc_shift);
  const int64_t gain_error = pol_updates_[pol].front().gain;
  const unsigned gain_shift = gain_shifts_[pol].front();
  const Polarization iq_step = pol_updates_[pol][1];
  pol_updates_[pol].erase(pol_updates_[pol].begin());
  gain_shifts_[pol].erase(gain_shifts_[pol].begin());
  const int64_t gain_step = ((gain_before_[pol] >> kGainExtension) * gain_error) >> (19 - kGainExtension + gain_shift);
  gain_before_[pol] = state.gain;
  if (!hold_gain_)
    state.gain = std::min<int64_t>(std::max<int64_t>(state.gain + gain_step, int64_t(16) << kGainExtension),
                                   (int64_t(1) << (18 + kGainExtension)) - 1);
  if (hold_loops_) return;
  const int64_t lsb = int64_t(1) << kGainExtension;
  state.q_gain = std::min<int64_t>(std::max<int64_t>(state.q_gain + iq_step.q_gain, 8192 * lsb), 131072 * lsb - 1);
  state.ortho = std::min<int64_t>(std::max<int64_t>(state.ortho + iq_step.ortho, -32768 * lsb), 32768 * lsb);
}

void Conditioner::word(const Config& config, const int8_t* const lanes[4], Cvec& x, Cvec& y) {
  const int samples_per_word = 2 * syms_;
  std::vector<int64_t> v[4];
  for (int lane = 0; lane < 4; lane++) {
    std::vector<int64_t> skewed;
    deskew(config, lane, lanes[lane], skewed);

    // dc removal
    v[lane].resize(samples_per_word);
    int64_t sum = 0;
    for (int n = 0; n < samples_per_word; n++) {
      v[lane][n] = saturate(skewed[n] - (dc_[lane] >> 16), 14);
      sum += v[lane][n];
    }
    dc_updates_[lane].push_back((sum * 65536) >> (log2_samples_ + config.dc_shift));
    if (!hold_loops_) dc_[lane] = saturate(dc_[lane] + dc_updates_[lane].front(), 29);
    dc_updates_[lane].erase(dc_updates_[lane].begin());
  }
  polarization(config, 0, v[0], v[1], x);
  polarization(config, 1, v[2], v[3], y);
  words_++;
}

Interpolator::Interpolator(int syms) : samples_(2 * syms) { reset(); }

void Interpolator::reset() {
  for (auto& h : history_) h.assign(2 * samples_, 0);
}

void Interpolator::component(const int64_t weights[4], int p, const std::vector<int64_t>& history, int64_t* out,
                             bool* sat) {
  for (int n = 0; n < samples_; n++) {
    int64_t sum = 0;
    for (int i = 0; i < 4; i++) sum += weights[i] * history[samples_ + n - p + 1 - i];
    out[n] = round_sat(sum, 14, 12, sat);
  }
}

void Interpolator::word(int64_t farrow_mu, const Cvec& x, const Cvec& y, Cvec& out_x, Cvec& out_y, bool* sat) {
  const int64_t d = farrow_mu + 32768;
  const int p = int(d >> 14);
  int64_t weights[4];
  lagrange_weights(d & 16383, 14, weights);

  for (int n = 0; n < samples_; n++) {
    history_[0][samples_ + n] = x[n].re;
    history_[1][samples_ + n] = x[n].im;
    history_[2][samples_ + n] = y[n].re;
    history_[3][samples_ + n] = y[n].im;
  }
  std::vector<int64_t> result[4];
  for (int c = 0; c < 4; c++) {
    result[c].resize(samples_);
    component(weights, p, history_[c], result[c].data(), sat);
  }
  out_x.resize(samples_);
  out_y.resize(samples_);
  for (int n = 0; n < samples_; n++) {
    out_x[n] = Cint{result[0][n], result[1][n]};
    out_y[n] = Cint{result[2][n], result[3][n]};
  }
  for (auto& h : history_) std::copy(h.begin() + samples_, h.end(), h.begin());
}

TimingLoop::TimingLoop(int syms)
    : bins_(4 * syms), tone_blocks_(kToneSamples / (2 * syms)), tone_shift_(0), window_(tone_blocks_) {
  while ((1 << tone_shift_) < tone_blocks_) tone_shift_++;
}

void TimingLoop::reset() {
  acc_ = 0;
  error_acc_ = 0;
  coherent_acc_ = 0;
  run_ = 0;
  lock_average_ = 0;
  locked_ = false;
  limited_ = false;
  for (auto& a : averages_) a = 0;
  for (auto& w : window_)
    for (auto& t : w) t = Cint();
  for (auto& t : window_sum_) t = Cint();
  window_next_ = 0;
  t_ = 0;
  proportional_ = 0;
  gain_ = 0;
}

TimingLoop::Detector TimingLoop::detect(const Cvec& x, const Cvec& y) const {
  Detector result;
  const Cvec* spectra[2] = {&x, &y};
  for (int pair = 0; pair < 4; pair++) {
    const Cvec& a = *spectra[pair >> 1];
    const Cvec& b = *spectra[pair & 1];
    Cint sum;
    const int high = band_high_ < 0 ? bins_ / 2 : band_high_;
    for (int k = band_low_; k < high; k++) {
      const Cint conj{b[k + bins_ / 2].re, -b[k + bins_ / 2].im};
      const Cint p = cmul(a[k], conj, 12, 24);
      sum.re += p.re;
      sum.im += p.im;
    }
    result.tone[pair] = Cint{saturate(sum.re, 18), saturate(sum.im, 18)};
  }
  determinant(result);
  return result;
}

void TimingLoop::determinant(Detector& result) {
  const Cint* t = result.tone;
  const Cint main = Cint{round_sat(t[0].re * t[3].re - t[0].im * t[3].im, 4, 32),
                         round_sat(t[0].re * t[3].im + t[0].im * t[3].re, 4, 32)};
  const Cint cross = Cint{round_sat(t[1].re * t[2].re - t[1].im * t[2].im, 4, 32),
                          round_sat(t[1].re * t[2].im + t[1].im * t[2].re, 4, 32)};
  result.det = Cint{main.re - cross.re, main.im - cross.im};
  const int64_t hi = std::max(std::llabs(result.det.re), std::llabs(result.det.im));
  const int64_t lo = std::min(std::llabs(result.det.re), std::llabs(result.det.im));
  result.magnitude = hi + (lo >> 2) + (lo >> 3);
}

int64_t TimingLoop::error(const Cvec& x, const Cvec& y) {
  const Detector block = detect(x, y);

  // running sum of the last tone_blocks_ tone matrices, floored to their mean
  Detector d;
  for (int pair = 0; pair < 4; pair++) {
    Cint& sum = window_sum_[pair];
    Cint& oldest = window_[window_next_][pair];
    sum.re += block.tone[pair].re - oldest.re;
    sum.im += block.tone[pair].im - oldest.im;
    oldest = block.tone[pair];
    d.tone[pair] = Cint{sum.re >> tone_shift_, sum.im >> tone_shift_};
  }
  window_next_ = (window_next_ + 1) % tone_blocks_;
  determinant(d);
  acc_ += d.magnitude - (acc_ >> 4);
  for (int i = kNormDelay; i > 0; i--) averages_[i] = averages_[i - 1];
  averages_[0] = acc_ >> 4;
  const int64_t average = averages_[kNormDelay];
  last_real_ = d.det.re;
  last_imag_ = d.det.im;
  return normalize(d.det.im, average);
}

int64_t TimingLoop::normalize(int64_t imag, int64_t average) {
  const int64_t minimum = int64_t(1) << 14;
  const int64_t clamped = std::max(average, minimum);
  int lead = 0;
  while (lead < 62 && (clamped >> (lead + 1)) != 0) lead++;

  if (normalization_ == Normalization::exact) {
    gain_ = double(last_real_) / double(clamped);
    return saturate(int64_t(std::floor(double(imag) * double(minimum) / double(clamped))), 16);
  }

  // the shift runs first, so the product needs 18 x 8 bits
  if (normalization_ == Normalization::table) {
    const int64_t entry = reciprocal((clamped >> (lead - 4)) & 15);
    gain_ = std::ldexp(double(last_real_) * double(entry), -8 - lead);
    return saturate((saturate(imag >> (lead - 14), 18) * entry) >> 8, 16);
  }

  const int shift = std::max(lead - 14, 0);
  gain_ = std::ldexp(double(last_real_), -shift - 14);
  return saturate(imag >> shift, 16);
}

void TimingLoop::step(const Config& config, int64_t error) {
  if (!config.enable) {
    disable();
    return;
  }
  const int64_t limit = int64_t(1) << 21;
  t_ = std::min(std::max(t_ + (error >> config.kp), -limit), limit);
  proportional_ = error >> config.ki;
  limited_ = std::llabs(t_) == limit || std::llabs(t_ + proportional_) >= limit;
}

TimingLoop::LockInput TimingLoop::lock_input(int64_t error) const {
  LockInput input;
  input.error = error;
  input.real = last_real_;
  input.average = averages_[2];
  input.tone = std::min<int64_t>(65535, averages_[3] >> 4);
  return input;
}

void TimingLoop::qualify(bool enable, int64_t tone_min, const LockInput& input) {
  if (!enable) {
    error_acc_ = 0;
    coherent_acc_ = 0;
    run_ = 0;
    locked_ = false;
    return;
  }
  lock_average_ = input.average;
  const bool tone_ok = input.tone >= tone_min;
  const bool enter = tone_ok && std::llabs(error_average()) <= 4096 && coherent_enter() && !limited_;
  const bool hold = tone_ok && coherent_hold();
  error_acc_ += input.error - (error_acc_ >> 8);
  coherent_acc_ += input.real - (coherent_acc_ >> kCoherentShift);
  if (locked_) {
    if (!hold) {
      locked_ = false;
      run_ = 0;
    }
  } else if (!enter) {
    run_ = 0;
  } else if (++run_ >= 1024) {
    locked_ = true;
  }
}

void TimingLoop::disable() {
  t_ = 0;
  proportional_ = 0;
  limited_ = false;
}

int64_t TimingLoop::tone() const { return std::min<int64_t>(65535, (acc_ >> 4) >> 4); }

int64_t TimingLoop::farrow_mu() const {
  const int64_t limit = int64_t(1) << 21;
  return std::min(std::max(t_ + proportional_, -limit), limit) >> 7;
}

Dispersion::Dispersion(int syms) : points_(4 * syms), fft_(4 * syms, false) {
  reset();
  set_coefficients(0, false);
}

void Dispersion::reset() {
  primed_ = false;
  for (int p = 0; p < 2; p++) {
    last_[p].assign(points_ / 2, Cint());
    block_[p].assign(points_, Cint());
  }
}

void Dispersion::set_coefficients(int64_t psnm, bool negate) {
  const int64_t d_eff = negate ? -psnm : psnm;
  const int64_t turn = int64_t(1) << 40;
  coef_.resize(points_);
  exact_.resize(points_);
  for (int k = 0; k < points_; k++) {
    const int64_t ks = k < points_ / 2 ? k : k - points_;
    int64_t phase = (d_eff * kCdBeta * ks * ks) % turn;
    if (phase < 0) phase += turn;
    const int64_t z = (-((phase + (int64_t(1) << 21)) >> 22)) & ((1 << 18) - 1);
    const double angle = 2 * kPi * double(z) / double(1 << 18);
    coef_[k].re = int64_t(std::floor(16384.0 * std::cos(angle) + 0.5));
    coef_[k].im = int64_t(std::floor(16384.0 * std::sin(angle) + 0.5));
    exact_[k] = std::polar(16384.0, -2 * kPi * double(phase) / double(turn));
  }
}

bool Dispersion::word(unsigned scale, const Cvec& x, const Cvec& y, Cvec& spectrum_x, Cvec& spectrum_y, bool* sat) {
  const Cvec* in[2] = {&x, &y};
  Cvec* out[2] = {&spectrum_x, &spectrum_y};
  const bool produce = primed_;
  primed_ = true;
  const int half = points_ / 2;
  for (int p = 0; p < 2; p++) {
    for (int n = 0; n < half; n++) {
      block_[p][n] = Cint{last_[p][n].re * 2, last_[p][n].im * 2};
      block_[p][half + n] = Cint{(*in[p])[n].re * 2, (*in[p])[n].im * 2};
    }
    last_[p] = *in[p];
    if (produce) fft_.run(block_[p], scale, *out[p], sat);
  }
  return produce;
}

void Dispersion::reference(unsigned scale, Dvec& spectrum_x, Dvec& spectrum_y) const {
  Dvec* out[2] = {&spectrum_x, &spectrum_y};
  for (int p = 0; p < 2; p++) {
    Dvec in(points_);
    for (int n = 0; n < points_; n++) in[n] = std::complex<double>(double(block_[p][n].re), double(block_[p][n].im));
    fft_.reference(in, scale, *out[p]);
  }
}

void Dispersion::multiply(const Cvec& spectrum, Cvec& out, bool* sat) const {
  out.resize(points_);
  for (int k = 0; k < points_; k++) out[k] = cmul(spectrum[k], coef_[k], 14, 16, sat);
}

Butterfly::Butterfly(int syms) : syms_(syms), points_(4 * syms), ifft_(2 * syms, true) {}

void Butterfly::block(unsigned scale, const Cvec& x, const Cvec& y, const Cvec& w, Cvec& out_x, Cvec& out_y,
                      bool* sat) const {
  const Cvec* in[2] = {&x, &y};
  Cvec* out[2] = {&out_x, &out_y};
  const int half = points_ / 2;
  for (int a = 0; a < 2; a++) {
    Cvec folded(half);
    for (int k = 0; k < half; k++) {
      int64_t re = 0;
      int64_t im = 0;
      for (int b = 0; b < 2; b++)
        for (int image = 0; image < 2; image++) {
          const int bin = k + image * half;
          const Cint p = cmul(w[(2 * a + b) * points_ + bin], (*in[b])[bin], 12, 21);
          re += p.re;
          im += p.im;
        }
      folded[k] = Cint{round_sat(re, 1, 16, sat), round_sat(im, 1, 16, sat)};
    }
    Cvec time;
    ifft_.run(folded, scale, time, sat);
    out[a]->resize(syms_);
    for (int lane = 0; lane < syms_; lane++) {
      const Cint& v = time[syms_ / 2 + lane];
      (*out[a])[lane] = Cint{round_sat(v.re, 2, 12, sat), round_sat(v.im, 2, 12, sat)};
    }
  }
}

Adaptation::Adaptation(int syms)
    : syms_(syms),
      points_(4 * syms),
      fft_(2 * syms, false),
      cons_forward_(4 * syms, false),
      cons_inverse_(4 * syms, true) {
  seed();
}

void Adaptation::seed() {
  w_.assign(8 * points_, 128);
  v_.assign(8 * points_, 0);
  // direct sets start as a half-sample delay, exp(-j pi k / N) with k signed, 0 beyond |k| = 9N/32
  const double pi = 3.141592653589793;
  for (int k = 0; k < points_; k++) {
    const int signed_bin = k < points_ / 2 ? k : k - points_;
    if (std::abs(signed_bin) > 9 * points_ / 32) continue;
    const double angle = pi * signed_bin / points_;
    const int64_t re = int64_t(std::floor(std::cos(angle) * 8192.0 + 0.5));
    const int64_t im = int64_t(std::floor(-std::sin(angle) * 8192.0 + 0.5));
    for (int set : {0, 3}) {
      w_[2 * (set * points_ + k)] = re * 256 + 128;
      w_[2 * (set * points_ + k) + 1] = im * 256 + 128;
    }
  }
}

Cint Adaptation::blind_error(const Cint& y, unsigned format, bool rde, bool* sat) {
  static const int64_t cma_radius[3] = {262144, 346030, 362008};
  static const int64_t rings16[3][2] = {{90, 471859}, {38, 262144}, {0, 52429}};
  static const int64_t rings64[9][2] = {{131, 611669}, {101, 461873}, {82, 362008}, {64, 312076}, {46, 212212},
                                        {34, 162280},  {21, 112347},  {9, 62415},   {0, 12483}};
  const int64_t re2 = y.re * y.re;
  const int64_t im2 = y.im * y.im;
  const int64_t level = (re2 >> 12) + (im2 >> 12);
  int64_t radius = cma_radius[format > 2 ? 0 : format];
  if (rde && format == 1) {
    for (auto& ring : rings16)
      if (level >= ring[0]) {
        radius = ring[1];
        break;
      }
  } else if (rde && format == 2) {
    for (auto& ring : rings64)
      if (level >= ring[0]) {
        radius = ring[1];
        break;
      }
  }
  const int64_t m = (radius + 128 - re2 - im2) >> 8;
  return cmul(y, Cint{m, 0}, 8, 16, sat);
}

Cint Adaptation::dd_error(const Cint& y, const Cint& d) { return Cint{(d.re - y.re) * 4, (d.im - y.im) * 4}; }

void Adaptation::update(const Config& config, const Cvec& error_x, const Cvec& error_y, const Cvec& spec_x,
                        const Cvec& spec_y, bool* sat) {
  const int half = points_ / 2;
  const Cvec* errors[2] = {&error_x, &error_y};
  const Cvec* spectra[2] = {&spec_x, &spec_y};
  Cvec error_spectrum[2];
  Cvec narrow[2];
  for (int p = 0; p < 2; p++) {
    Cvec block(half);
    for (int lane = 0; lane < syms_; lane++) block[syms_ / 2 + lane] = (*errors[p])[lane];
    fft_.run(block, config.fft_scale, error_spectrum[p], sat);
    narrow[p].resize(points_);
    for (int k = 0; k < points_; k++)
      narrow[p][k] = Cint{round_sat((*spectra[p])[k].re, 6, 8, sat), -round_sat((*spectra[p])[k].im, 6, 8, sat)};
  }

  const int shift = int(std::max(config.mu, 6u)) - 6;
  const int rate_shift = int(std::max(config.nu, 6u)) - 6;
  const int64_t limit = int64_t(1) << 23;
  const int64_t v_limit = limit << kVFrac;
  for (int a = 0; a < 2; a++)
    for (int b = 0; b < 2; b++)
      for (int k = 0; k < points_; k++) {
        const Cint g = cmul(error_spectrum[a][k % half], narrow[b][k], 0, 24, sat);
        const int index = 2 * ((2 * a + b) * points_ + k);
        const int64_t parts[2] = {g.re, g.im};
        for (int c = 0; c < 2; c++) {
          const int64_t step = shift ? (parts[c] + (int64_t(1) << (shift - 1))) >> shift : parts[c];
          const int64_t old_v = config.nu ? v_[index + c] : 0;
          const int64_t v_step = (old_v + (int64_t(1) << (kVFrac - 1))) >> kVFrac;
          w_[index + c] = std::min(std::max(w_[index + c] + step + v_step, -limit), limit - 1);
          if (config.nu) {
            const int64_t fine = parts[c] * (int64_t(1) << kVFrac);
            const int64_t rate = rate_shift ? (fine + (int64_t(1) << (rate_shift - 1))) >> rate_shift : fine;
            v_[index + c] = std::min(std::max(old_v + rate, -v_limit), v_limit - 1);
          } else {
            v_[index + c] = 0;
          }
        }
      }
}

void Adaptation::coefficients(Cvec& w) const {
  w.resize(4 * points_);
  for (int i = 0; i < 4 * points_; i++) w[i] = Cint{w_[2 * i] >> 8, w_[2 * i + 1] >> 8};
}

void Adaptation::load(const Cvec& w) {
  for (int i = 0; i < 4 * points_; i++) {
    w_[2 * i] = w[i].re * 256 + 128;
    w_[2 * i + 1] = w[i].im * 256 + 128;
  }
}

void Adaptation::read_taps(int set, const std::vector<int64_t>& store, Cvec& taps, bool* sat) const {
  Cvec spectrum(points_);
  const int base = 2 * (set % 4) * points_;
  for (int k = 0; k < points_; k++) {
    const int64_t re = store[base + 2 * k];
    const int64_t im = store[base + 2 * k + 1];
    spectrum[k] = set < 4 ? Cint{re >> 8, im >> 8} : Cint{saturate(re >> kVFrac, 16, sat), saturate(im >> kVFrac, 16, sat)};
  }
  inverse_taps(spectrum, taps, sat);
}

void Adaptation::inverse_taps(const Cvec& spectrum, Cvec& taps, bool* sat) const {
  cons_inverse_.run(spectrum, (1u << log2_int(points_)) - 1, taps, sat);
}

void Adaptation::cut_difference(int set, const Cvec& taps, int span, int shift, unsigned scale,
                                std::vector<int64_t>& diff, bool* sat) const {
  const int low = -(span / 2);
  const int high = span - 1 - span / 2;
  Cvec delta(points_);
  for (int n = 0; n < points_; n++) {
    const int tap = n < points_ / 2 ? n : n - points_;
    Cint kept;
    if (tap >= low && tap <= high) kept = taps[(tap + 2 * shift + points_) % points_];
    delta[n] = Cint{saturate(kept.re - taps[n].re, 16, sat), saturate(kept.im - taps[n].im, 16, sat)};
    if (std::llabs(delta[n].re) <= kConsDeadZone) delta[n].re = 0;
    if (std::llabs(delta[n].im) <= kConsDeadZone) delta[n].im = 0;
  }

  // every halving of the forward pass is given back by the shift
  const unsigned used = scale & ((1u << log2_int(points_)) - 1);
  int halvings = 0;
  for (unsigned bits = used; bits; bits >>= 1) halvings += bits & 1;
  const int left = (set < 4 ? 8 : kVFrac) + halvings;
  Cvec spectrum;
  cons_forward_.run(delta, used, spectrum, sat);
  diff.resize(2 * points_);
  for (int k = 0; k < points_; k++) {
    diff[2 * k] = spectrum[k].re * (int64_t(1) << left);
    diff[2 * k + 1] = spectrum[k].im * (int64_t(1) << left);
  }
}

void Adaptation::add_difference(int set, const std::vector<int64_t>& diff, bool* sat) {
  std::vector<int64_t>& store = set < 4 ? w_ : v_;
  const int base = 2 * (set % 4) * points_;
  const int width = set < 4 ? 24 : 24 + kVFrac;
  for (int i = 0; i < 2 * points_; i++) store[base + i] = saturate(store[base + i] + diff[i], width, sat);
}

Adaptation::Moments Adaptation::moments(const Cvec taps[4], int span) {
  const int points = int(taps[0].size());
  const int low = -(span / 2);
  const int high = span - 1 - span / 2;
  Moments m;
  for (int tap = -16; tap < 16; tap++) {
    if (tap < low || tap > high) continue;
    // each set's tap energy is truncated to 2^-17, as the unit keeps it
    int64_t energy = 0;
    for (int set = 0; set < 4; set++) {
      const Cint& w = taps[set][(tap + points) % points];
      energy += (w.re * w.re + w.im * w.im) >> 9;
    }
    m.energy += energy;
    m.first += tap * energy;
    m.second += int64_t(tap) * tap * energy;
  }
  return m;
}

double Adaptation::dgd_estimate(const Cvec taps[4], int span, int skew) {
  const int points = int(taps[0].size());
  const int low = -(span / 2);
  const int high = span - 1 - span / 2;
  auto raw = [&](int set, int n) {
    if (n < low || n > high) return std::complex<double>();
    const Cint& w = taps[set][(n + points) % points];
    return std::complex<double>(double(w.re), double(w.im));
  };

  // every set limited to the signal band by (1, 4, 6, 4, 1) / 16, kept at the 32 positions
  static const double kBand[5] = {1 / 16.0, 4 / 16.0, 6 / 16.0, 4 / 16.0, 1 / 16.0};
  std::complex<double> band[4][32];
  for (int set = 0; set < 4; set++)
    for (int n = -16; n < 16; n++) {
      std::complex<double> sum;
      for (int i = -2; i <= 2; i++) sum += kBand[i + 2] * raw(set, n - i);
      band[set][n + 16] = sum;
    }
  auto tap = [&](int set, int n) {
    if (n < -16 || n > 15) return std::complex<double>();
    return band[set][n + 16];
  };

  // row energies and first moments
  double energy[2] = {0, 0};
  double first[2] = {0, 0};
  for (int n = -16; n < 16; n++)
    for (int row = 0; row < 2; row++) {
      const double e = std::norm(tap(2 * row, n)) + std::norm(tap(2 * row + 1, n));
      energy[row] += e;
      first[row] += n * e;
    }
  if (energy[0] <= 0 || energy[1] <= 0) return -1;

  // cross moment against the y row moved by the skew
  std::complex<double> cross;
  for (int n = -16; n < 16; n++)
    cross += double(n) * (tap(0, n) * std::conj(tap(2, n - 2 * skew)) + tap(1, n) * std::conj(tap(3, n - 2 * skew)));

  const double offset = (first[0] / energy[0] - first[1] / energy[1] - 2 * skew) / 2;
  const double square = offset * offset + std::norm(cross) / (energy[0] * energy[1]);
  return std::sqrt(std::max(0.0, square));
}

bool Adaptation::singular(const Cvec& w, int points, unsigned threshold) {
  __int128 det_sum = 0;
  __int128 norm_sum = 0;
  for (int j = 0; j < 8; j++) {
    const int bin = ((j - 4) * points / 32 + points) % points;
    const Cint& a = w[bin];
    const Cint& b = w[points + bin];
    const Cint& c = w[2 * points + bin];
    const Cint& d = w[3 * points + bin];
    const __int128 det_re = __int128(a.re) * d.re - __int128(a.im) * d.im - (__int128(b.re) * c.re - __int128(b.im) * c.im);
    const __int128 det_im = __int128(a.re) * d.im + __int128(a.im) * d.re - (__int128(b.re) * c.im + __int128(b.im) * c.re);
    det_sum += det_re * det_re + det_im * det_im;
    __int128 norm = 0;
    for (const Cint* v : {&a, &b, &c, &d}) norm += __int128(v->re) * v->re + __int128(v->im) * v->im;
    norm_sum += norm * norm;
  }

  // (|w|^2 / 2)^2 is kept as |w|^4 / 4 to stay in integers
  return 4 * 65536 * det_sum < __int128(threshold) * threshold * norm_sum;
}

void Adaptation::reseed_y() {
  // the stored words sit half an ea_w lsb above their value, so negation goes around that offset
  for (int k = 0; k < points_; k++) {
    const int xx = 2 * k;
    const int xy = 2 * (points_ + k);
    const int yx = 2 * (2 * points_ + k);
    const int yy = 2 * (3 * points_ + k);
    w_[yx] = saturate(256 - w_[xy], 24);
    w_[yx + 1] = w_[xy + 1];
    w_[yy] = w_[xx];
    w_[yy + 1] = saturate(256 - w_[xx + 1], 24);
    for (int i = 0; i < 2; i++) {
      v_[yx + i] = 0;
      v_[yy + i] = 0;
    }
  }
}

}  // namespace front
}  // namespace kb
