#pragma once

#include <complex>
#include <cstdint>
#include <deque>
#include <map>
#include <random>
#include <vector>

#include "kb_model.h"

namespace kb {

struct ChannelConfig {
  double baud = 12.288e9;
  double rolloff = 0.1;
  double cd_psnm = 0;
  double dgd_symbols = 0;
  bool random_sop = true;
  double sop_rate = 0;   // rad/s on the Poincare sphere
  double linewidth = 0;  // combined, Hz
  double fo_hz = 0;
  double esn0_db = 60;
  double sco_ppm = 0;  // ADC clock above twice the symbol rate
  double sample_phase = 0;  // first ADC sample late by this part of a symbol
  int skew_int[4] = {0, 0, 0, 0};      // lane delay in ADC samples, xi xq yi yq
  double skew_frac[4] = {0, 0, 0, 0};  // extra lane delay, ADC samples
  double adc_rms = 24;                 // per lane, LSB
  double iq_gain_db[2] = {0, 0};     // q against i, per polarization
  double iq_phase_deg[2] = {0, 0};   // q axis tilt toward i, per polarization
  bool swap_xy = false;
  bool invert = false;
  bool invert_y = false;  // y alone spectrally inverted, at the transmitter
  uint64_t seed = 1;
};

class Transmitter {
 public:
  Transmitter(const FrameConfig& cfg, uint64_t seed) : cfg_(cfg), rng_(seed) {}

  // the frame configuration used from superframe index sf on
  void change_config(const FrameConfig& cfg, int64_t sf) { pending_[sf] = cfg; }
  void symbol(int64_t m, cplx* out);
  const Superframe* superframe(int64_t index) const;
  int64_t first_stored() const { return base_; }
  int64_t last_started() const { return base_ + int64_t(frames_.size()) - 1; }
  int64_t superframe_of(int64_t m) const;

 private:
  void extend();

  FrameConfig cfg_;
  std::mt19937_64 rng_;
  std::map<int64_t, FrameConfig> pending_;
  std::deque<Superframe> frames_;
  std::deque<int64_t> starts_;
  int64_t base_ = 0;
  int64_t next_start_ = 0;
};

class Channel {
 public:
  Channel(const ChannelConfig& ch, Transmitter& tx);
  const ChannelConfig& config() const { return ch_; }
  void set_sop_rate(double rate) { ch_.sop_rate = rate; }
  void set_sco_ppm(double ppm) { ch_.sco_ppm = ppm; }

  // quarter-turn phase step on the polarizations in mask (bit 0 X, bit 1 Y),
  // both at the same sample when both bits are set
  void inject_slip(int mask);
  // the same from transmitted symbol m on, false once that sample is produced;
  // the step is placed halfway before symbol m, or later by the given samples
  bool inject_slip_at(int64_t m, int mask, int late_samples = 0);
  int64_t slips_injected(int pol) const { return slip_count_[pol]; }

  // one ADC word of 2*S samples per lane, taken with the synthesizer word
  // that the lagged synthesizer model currently produces
  void adc_word(int syms, double synth, int8_t* lanes[4]);
  void skip_word(int syms, double synth) { adc_word(syms, synth, nullptr); }

  // waveform access for the model cross-check
  cplx filtered(int pol, int64_t n);
  double noise_sigma() const { return noise_sigma_; }
  const double* sop_axis() const { return sop_axis_; }
  cplx sop_in[2][2];
  cplx sop_out[2][2];
  std::vector<double>* raw = nullptr;
  double adc_gain() const { return gain_; }
  double time() const { return t_adc_; }
  int64_t adc_symbol() const { return int64_t(t_adc_ - nover_ / 2) / 4; }

 private:
  void produce_block();
  double lane_value(int lane, double t);

  ChannelConfig ch_;
  Transmitter& tx_;
  std::mt19937_64 rng_;
  std::normal_distribution<double> gauss_;

  std::vector<double> rrc_;
  int rrc_half_ = 0;
  int64_t tx_next_ = 0;
  std::deque<cplx> tx_hist_[2];
  int64_t tx_hist_base_ = 0;
  std::deque<cplx> tx_syms_[2];
  int64_t tx_sym_base_ = 0;

  int nfft_ = 4096;
  int nover_ = 1024;
  std::vector<std::complex<double>> h_[4];
  std::vector<cplx> ola_in_[2];

  std::vector<cplx> out_[2];
  int64_t out_base_ = 0;
  int64_t out_end_ = 0;

  double sop_axis_[3] = {1, 0, 0};
  double phase_ = 0;
  double slip_phase_[2] = {0, 0};
  std::map<int64_t, int> slips_;
  int64_t slip_count_[2] = {0, 0};
  double iq_cross_[2] = {0, 0};
  double iq_direct_[2] = {1, 1};
  double noise_sigma_ = 0;
  double gain_ = 1;

  std::vector<double> interp_;
  int interp_half_ = 16;
  int interp_phases_ = 1024;
  double t_adc_ = 0;
};

}  // namespace kb
