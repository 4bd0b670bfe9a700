#include "kb_model.h"

#include <cmath>
#include <limits>

namespace kb {

static const int kLevels[3][8] = {
    {1, -1},
    {3, 1, -3, -1},
    {7, 5, 1, 3, -7, -5, -1, -3},
};

int bits_per_dim(int format) { return format == FMT_QAM64 ? 3 : format == FMT_QAM16 ? 2 : 1; }

int FrameConfig::bits_per_dim() const { return kb::bits_per_dim(format); }

double format_scale(int format) {
  if (format == FMT_QAM64) return 1.0 / std::sqrt(42.0);
  if (format == FMT_QAM16) return 1.0 / std::sqrt(10.0);
  return 1.0 / std::sqrt(2.0);
}

int Lfsr::step() {
  int out = (state_ >> 14) & 1;
  int tap = pol_ == 0 ? 13 : 3;
  int f = out ^ ((state_ >> tap) & 1);
  state_ = ((state_ << 1) | f) & 0x7fff;
  return out;
}

KnownSymbols known_symbols(const FrameConfig& cfg, int pol) {
  KnownSymbols k;
  Lfsr lfsr(pol);
  for (int n = 0; n < cfg.train_symbols(); n++) {
    int i = lfsr.step();
    int q = lfsr.step();
    k.train.push_back(i | (q << 1));
  }
  for (int j = 0; j < cfg.pilots(); j++) {
    int i = lfsr.step();
    int q = lfsr.step();
    k.pilot.push_back(i | (q << 1));
  }
  return k;
}

cplx qpsk_from_ref(uint8_t ref) {
  const double a = 1.0 / std::sqrt(2.0);
  return cplx((ref & 1) ? -a : a, (ref & 2) ? -a : a);
}

std::vector<uint8_t> superframe_tags(const FrameConfig& cfg) {
  std::vector<uint8_t> tags(cfg.sf_symbols());
  for (int i = 0; i < cfg.sf_symbols(); i++) {
    int p = i - cfg.train_symbols();
    if (p < 0)
      tags[i] = TAG_TRAIN;
    else
      tags[i] = (p % cfg.pilot_k == 0) ? TAG_PILOT : TAG_PAYLOAD;
  }
  return tags;
}

int pam_level(int bpd, const uint8_t* bits) {
  int index = 0;
  for (int b = 0; b < bpd; b++) index = (index << 1) | (bits[b] & 1);
  return kLevels[bpd - 1][index];
}

cplx map_symbol(int format, const uint8_t* bits) {
  int bpd = bits_per_dim(format);
  double s = format_scale(format);
  return cplx(pam_level(bpd, bits) * s, pam_level(bpd, bits + bpd) * s);
}

void maxlog_llr(int format, cplx y, double scale, double* llr) {
  int bpd = bits_per_dim(format);
  double s = format_scale(format);
  int npts = 1 << bpd;
  for (int dim = 0; dim < 2; dim++) {
    double v = dim == 0 ? y.real() : y.imag();
    for (int b = 0; b < bpd; b++) {
      double d0 = std::numeric_limits<double>::max();
      double d1 = d0;
      for (int idx = 0; idx < npts; idx++) {
        double e = v - kLevels[bpd - 1][idx] * s;
        bool one = (idx >> (bpd - 1 - b)) & 1;
        double& d = one ? d1 : d0;
        if (e * e < d) d = e * e;
      }
      llr[dim * bpd + b] = (d1 - d0) * scale;
    }
  }
}

std::vector<LlrWord> pack_superframe(const FrameConfig& cfg, const std::vector<int>& llrs) {
  std::vector<LlrWord> words;
  const int per_word = cfg.llr_per_word();
  for (size_t i = 0; i < llrs.size(); i += per_word) {
    LlrWord w;
    w.sof = i == 0;
    w.llr.assign(per_word, 0);
    for (int j = 0; j < per_word && i + j < llrs.size(); j++) w.llr[j] = llrs[i + j];
    words.push_back(w);
  }
  return words;
}

// bit error rate of max-log (nearest point) decisions on Gray square QAM,
// exact per dimension
static double qfunc(double x) { return 0.5 * std::erfc(x / std::sqrt(2.0)); }

double theory_ber(int format, double esn0_db) {
  const int bpd = bits_per_dim(format);
  const int m = 1 << bpd;
  const double scale = format_scale(format);
  const double sigma = std::sqrt(0.5 / std::pow(10.0, esn0_db / 10));
  std::vector<double> lvl(m);
  std::vector<int> code(m);
  for (int idx = 0; idx < m; idx++) {
    uint8_t bits[3];
    for (int b = 0; b < bpd; b++) bits[b] = (idx >> (bpd - 1 - b)) & 1;
    int l = pam_level(bpd, bits);
    int pos = (l + m - 1) / 2;
    lvl[pos] = l * scale;
    code[pos] = idx;
  }
  double total = 0;
  for (int i = 0; i < m; i++)
    for (int j = 0; j < m; j++) {
      if (i == j) continue;
      double lo = j == 0 ? -1e30 : 0.5 * (lvl[j] + lvl[j - 1]);
      double hi = j == m - 1 ? 1e30 : 0.5 * (lvl[j] + lvl[j + 1]);
      double p = qfunc((lo - lvl[i]) / sigma) - qfunc((hi - lvl[i]) / sigma);
      total += p * __builtin_popcount(code[i] ^ code[j]);
    }
  return total / (m * bpd);
}

double theory_esn0_db(int format, double ber) {
  double lo = -10, hi = 40;
  for (int i = 0; i < 100; i++) {
    double mid = 0.5 * (lo + hi);
    if (theory_ber(format, mid) > ber)
      lo = mid;
    else
      hi = mid;
  }
  return 0.5 * (lo + hi);
}

double qpsk_llr_mean(double noise) { return qpsk_llr_mean(noise, noise); }

double qpsk_llr_mean(double noise, double applied) {
  // the llr is 8/a times the part in level units, which is 1 plus noise of variance n
  const double mean = 8 / applied;
  const double sigma = 8 * std::sqrt(noise) / applied;
  double sum = 0, weight = 0;
  for (int i = -4000; i <= 4000; i++) {
    double x = mean + sigma * i / 500.0;
    double w = std::exp(-0.5 * (i / 500.0) * (i / 500.0));
    sum += w * std::min(127.0, std::max(-128.0, std::round(x)));
    weight += w;
  }
  return sum / weight;
}

}  // namespace kb
