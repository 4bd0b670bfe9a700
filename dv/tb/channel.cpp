#include "channel.h"

#include <algorithm>
#include <cmath>

#include "fft.h"

namespace kb {

static const double kLambda = 1550e-9;
static const double kLight = 299792458.0;
static const int kSps = 4;
static const int kRrcSpan = 32;

void Transmitter::extend() {
  int64_t index = base_ + int64_t(frames_.size());
  auto it = pending_.find(index);
  if (it != pending_.end()) cfg_ = it->second;
  frames_.push_back(make_superframe(cfg_, rng_));
  starts_.push_back(next_start_);
  next_start_ += cfg_.sf_symbols();
  while (frames_.size() > 192) {
    frames_.pop_front();
    starts_.pop_front();
    base_++;
  }
}

int64_t Transmitter::superframe_of(int64_t m) const {
  for (size_t i = starts_.size(); i-- > 0;)
    if (m >= starts_[i]) return base_ + int64_t(i);
  return -1;
}

void Transmitter::symbol(int64_t m, cplx* out) {
  while (m >= next_start_) extend();
  int64_t index = superframe_of(m);
  const Superframe& sf = frames_[index - base_];
  int64_t offset = m - starts_[index - base_];
  out[0] = sf.sym[0][offset];
  out[1] = sf.sym[1][offset];
}

const Superframe* Transmitter::superframe(int64_t index) const {
  if (index < base_ || index >= base_ + int64_t(frames_.size())) return nullptr;
  return &frames_[index - base_];
}

static double rrc_tap(double t, double beta) {
  if (std::fabs(t) < 1e-12) return 1.0 - beta + 4 * beta / M_PI;
  if (beta > 0 && std::fabs(std::fabs(t) - 1 / (4 * beta)) < 1e-9)
    return beta / std::sqrt(2.0) *
           ((1 + 2 / M_PI) * std::sin(M_PI / (4 * beta)) + (1 - 2 / M_PI) * std::cos(M_PI / (4 * beta)));
  double num = std::sin(M_PI * t * (1 - beta)) + 4 * beta * t * std::cos(M_PI * t * (1 + beta));
  double den = M_PI * t * (1 - (4 * beta * t) * (4 * beta * t));
  return num / den;
}

static double bessel_i0(double x) {
  double sum = 1, term = 1;
  for (int k = 1; k < 50; k++) {
    term *= (x / (2 * k)) * (x / (2 * k));
    sum += term;
  }
  return sum;
}

Channel::Channel(const ChannelConfig& ch, Transmitter& tx) : ch_(ch), tx_(tx), rng_(ch.seed ^ 0x9e3779b97f4a7c15ull) {
  // pulse shaping
  rrc_half_ = kRrcSpan * kSps;
  rrc_.resize(2 * rrc_half_ + 1);
  double energy = 0;
  for (int k = -rrc_half_; k <= rrc_half_; k++) {
    double v = rrc_tap(double(k) / kSps, ch_.rolloff);
    rrc_[k + rrc_half_] = v;
    energy += v * v;
  }
  for (auto& v : rrc_) v *= std::sqrt(kSps / energy);

  // polarization state
  std::uniform_real_distribution<double> uni(0, 1);
  cplx u1[2][2] = {{1, 0}, {0, 1}};
  cplx u2[2][2] = {{1, 0}, {0, 1}};
  if (ch_.random_sop) {
    for (auto* u : {&u1, &u2}) {
      double a = std::acos(std::sqrt(uni(rng_)));
      double p1 = 2 * M_PI * uni(rng_);
      double p2 = 2 * M_PI * uni(rng_);
      (*u)[0][0] = std::polar(std::cos(a), p1);
      (*u)[0][1] = -std::polar(std::sin(a), -p2);
      (*u)[1][0] = std::polar(std::sin(a), p2);
      (*u)[1][1] = std::polar(std::cos(a), -p1);
    }
    double z = 2 * uni(rng_) - 1;
    double az = 2 * M_PI * uni(rng_);
    double r = std::sqrt(1 - z * z);
    sop_axis_[0] = z;
    sop_axis_[1] = r * std::cos(az);
    sop_axis_[2] = r * std::sin(az);
  }

  for (int a = 0; a < 2; a++)
    for (int b = 0; b < 2; b++) {
      sop_in[a][b] = u1[a][b];
      sop_out[a][b] = u2[a][b];
    }

  // dispersion, dgd and fixed sop as one 2x2 response
  // a delay of half the overlap is added so that the two-sided dispersion
  // response stays inside the block.
  const double fs = kSps * ch_.baud;
  const double d_sm = ch_.cd_psnm * 1e-3;
  const double tau = ch_.dgd_symbols / ch_.baud;
  for (auto& h : h_) h.assign(nfft_, 0);
  for (int k = 0; k < nfft_; k++) {
    double f = (k < nfft_ / 2 ? k : k - nfft_) * fs / nfft_;
    double cd = M_PI * kLambda * kLambda * d_sm * f * f / kLight;
    double lin = -2 * M_PI * f * (nover_ / 2) / fs;
    cplx common = std::polar(1.0, cd + lin);
    cplx dgd[2] = {std::polar(1.0, M_PI * f * tau), std::polar(1.0, -M_PI * f * tau)};
    for (int a = 0; a < 2; a++)
      for (int b = 0; b < 2; b++) {
        cplx sum = 0;
        for (int m = 0; m < 2; m++) sum += u2[a][m] * dgd[m] * u1[m][b];
        h_[2 * a + b][k] = sum * common;
      }
  }
  for (int p = 0; p < 2; p++) ola_in_[p].assign(nfft_, 0);

  // receiver i/q imbalance: q' = g (q cos(phi) + i sin(phi))
  for (int p = 0; p < 2; p++) {
    const double g = std::pow(10.0, ch_.iq_gain_db[p] / 20);
    const double phi = ch_.iq_phase_deg[p] * M_PI / 180;
    iq_direct_[p] = g * std::cos(phi);
    iq_cross_[p] = g * std::sin(phi);
  }

  // adc
  double snr = std::pow(10.0, ch_.esn0_db / 10);
  noise_sigma_ = std::sqrt(1.0 / snr);
  gain_ = ch_.adc_rms / std::sqrt(0.5 + noise_sigma_ * noise_sigma_);

  interp_.resize((2 * interp_half_) * (interp_phases_ + 1));
  const double beta = 9.0;
  for (int ph = 0; ph <= interp_phases_; ph++) {
    double frac = double(ph) / interp_phases_;
    for (int i = 0; i < 2 * interp_half_; i++) {
      double x = (i - interp_half_ + 1) - frac;
      double s = std::fabs(x) < 1e-12 ? 1.0 : std::sin(M_PI * x) / (M_PI * x);
      double r = x / interp_half_;
      double w = std::fabs(r) >= 1 ? 0 : bessel_i0(beta * std::sqrt(1 - r * r)) / bessel_i0(beta);
      interp_[ph * 2 * interp_half_ + i] = s * w;
    }
  }
  t_adc_ = 2 * nfft_ + ch_.sample_phase * kSps;
}

void Channel::produce_block() {
  const int nnew = nfft_ - nover_;
  const double fs = kSps * ch_.baud;

  // shaped transmit samples
  for (int p = 0; p < 2; p++) std::copy(ola_in_[p].begin() + nnew, ola_in_[p].end(), ola_in_[p].begin());
  for (int i = 0; i < nnew; i++) {
    int64_t n = tx_next_++;
    int64_t m_lo = (n - rrc_half_ + kSps - 1) / kSps;
    if (n - rrc_half_ < 0) m_lo = 0;
    int64_t m_hi = (n + rrc_half_) / kSps;
    while (tx_sym_base_ + int64_t(tx_syms_[0].size()) <= m_hi) {
      cplx s[2];
      tx_.symbol(tx_sym_base_ + int64_t(tx_syms_[0].size()), s);
      // y inverted at the transmitter, ahead of the fiber and the carrier offset
      if (ch_.invert_y) s[1] = std::conj(s[1]);
      tx_syms_[0].push_back(s[0]);
      tx_syms_[1].push_back(s[1]);
    }
    cplx acc[2] = {0, 0};
    for (int64_t m = m_lo; m <= m_hi; m++) {
      double h = rrc_[n - kSps * m + rrc_half_];
      acc[0] += h * tx_syms_[0][m - tx_sym_base_];
      acc[1] += h * tx_syms_[1][m - tx_sym_base_];
    }
    ola_in_[0][nover_ + i] = acc[0];
    ola_in_[1][nover_ + i] = acc[1];
    while (tx_sym_base_ < m_lo - 4) {
      tx_syms_[0].pop_front();
      tx_syms_[1].pop_front();
      tx_sym_base_++;
    }
  }

  // linear channel
  std::vector<cplx> spec[2] = {ola_in_[0], ola_in_[1]};
  fft(spec[0], false);
  fft(spec[1], false);
  std::vector<cplx> y[2];
  for (int a = 0; a < 2; a++) {
    y[a].resize(nfft_);
    for (int k = 0; k < nfft_; k++) y[a][k] = h_[2 * a][k] * spec[0][k] + h_[2 * a + 1][k] * spec[1][k];
    fft(y[a], true);
  }

  // time-varying sop, laser phase and frequency offset
  std::normal_distribution<double> pn(0, std::sqrt(2 * M_PI * ch_.linewidth / fs));
  int64_t keep = std::max<int64_t>(0, out_end_ - out_base_ - (1 << 15));
  for (int p = 0; p < 2; p++) out_[p].erase(out_[p].begin(), out_[p].begin() + keep);
  out_base_ += keep;
  for (int i = 0; i < nnew; i++) {
    int64_t n = out_end_ + i;
    double t = n / fs;
    cplx x0 = y[0][nover_ + i];
    cplx x1 = y[1][nover_ + i];
    if (ch_.sop_rate != 0) {
      double a = ch_.sop_rate * t / 2;
      double c = std::cos(a), s = std::sin(a);
      const double* u = sop_axis_;
      // exp(-j a n.sigma) with sigma1 = diag(1,-1), sigma2 = [[0,1],[1,0]], sigma3 = [[0,-j],[j,0]]
      cplx r00(c, -s * u[0]);
      cplx r11(c, s * u[0]);
      cplx r01 = cplx(0, -s) * cplx(u[1], -u[2]);
      cplx r10 = cplx(0, -s) * cplx(u[1], u[2]);
      cplx z0 = r00 * x0 + r01 * x1;
      cplx z1 = r10 * x0 + r11 * x1;
      x0 = z0;
      x1 = z1;
    }
    phase_ += 2 * M_PI * ch_.fo_hz / fs;
    if (ch_.linewidth > 0) phase_ += pn(rng_);
    if (phase_ > M_PI) phase_ -= 2 * M_PI;
    if (phase_ < -M_PI) phase_ += 2 * M_PI;
    auto slip = slips_.find(n);
    if (slip != slips_.end()) {
      for (int p = 0; p < 2; p++)
        if ((slip->second >> p) & 1) {
          slip_phase_[p] += M_PI / 2;
          slip_count_[p]++;
        }
      slips_.erase(slip);
    }
    cplx rot = std::polar(1.0, phase_);
    cplx field[2] = {x0 * rot * std::polar(1.0, slip_phase_[0]), x1 * rot * std::polar(1.0, slip_phase_[1])};
    for (int p = 0; p < 2; p++) {
      const double q = iq_direct_[p] * field[p].imag() + iq_cross_[p] * field[p].real();
      out_[p].push_back(cplx(field[p].real(), q));
    }
  }
  out_end_ += nnew;
}

void Channel::inject_slip(int mask) {
  // samples up to out_end_ are already in the interpolator history
  const int64_t at = std::max<int64_t>(out_end_, int64_t(t_adc_) + 2 * interp_half_);
  slips_[at] |= mask & 3;
}

bool Channel::inject_slip_at(int64_t m, int mask, int late_samples) {
  // halfway between symbols m - 1 and m, behind the half-overlap delay of the response
  const int64_t at = kSps * m - kSps / 2 + late_samples + nover_ / 2;
  if (at < out_end_) return false;
  slips_[at] |= mask & 3;
  return true;
}

cplx Channel::filtered(int pol, int64_t n) {
  while (n >= out_end_) produce_block();
  return out_[pol][n - out_base_];
}

double Channel::lane_value(int lane, double t) {
  int64_t base = int64_t(std::floor(t));
  double frac = t - base;
  int ph = int(std::lround(frac * interp_phases_));
  const double* taps = &interp_[ph * 2 * interp_half_];
  int pol = lane / 2;
  if (ch_.swap_xy) pol ^= 1;
  const int64_t first = base - interp_half_ + 1;
  filtered(pol, first + 2 * interp_half_ - 1);
  const double* v = reinterpret_cast<const double*>(&out_[pol][first - out_base_]) + (lane & 1);
  double acc = 0;
  for (int i = 0; i < 2 * interp_half_; i++) acc += taps[i] * v[2 * i];
  if ((lane & 1) && ch_.invert) acc = -acc;
  return acc;
}

void Channel::adc_word(int syms, double synth, int8_t* lanes[4]) {
  const double step = kSps / 2.0 / ((1 + ch_.sco_ppm * 1e-6) * (1 + synth * std::ldexp(1.0, -32)));
  for (int j = 0; j < 2 * syms; j++) {
    for (int lane = 0; lane < 4; lane++) {
      double delay = (ch_.skew_int[lane] + ch_.skew_frac[lane]) * (kSps / 2.0);
      double clean = lane_value(lane, t_adc_ - delay);
      if (raw) raw->push_back(clean * gain_);
      double v = clean + noise_sigma_ * gauss_(rng_);
      long q = std::lround(v * gain_);
      q = std::min(127L, std::max(-128L, q));
      if (lanes) lanes[lane][j] = int8_t(q);
    }
    t_adc_ += step;
  }
}

}  // namespace kb
