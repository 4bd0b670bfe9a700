#pragma once

#include <array>
#include <complex>
#include <cstdint>
#include <vector>

namespace kb {
namespace front {

struct Cint {
  int64_t re = 0;
  int64_t im = 0;
};

using Cvec = std::vector<Cint>;
using Dvec = std::vector<std::complex<double>>;

int64_t round_sat(int64_t value, int shift, int width, bool* sat = nullptr);
int64_t saturate(int64_t value, int width, bool* sat = nullptr);
Cint cmul(const Cint& a, const Cint& b, int shift, int width, bool* sat = nullptr);

// cubic lagrange weights with 14 fraction bits, mu has frac_bits bits
void lagrange_weights(int64_t mu, int frac_bits, int64_t weights[4]);

// block transform of kb_fft, bit-exact, and its double-precision reference
class BlockFft {
 public:
  BlockFft(int points, bool inverse);
  int points() const { return points_; }
  void run(const Cvec& in, unsigned scale, Cvec& out, bool* sat = nullptr) const;
  void reference(const Dvec& in, unsigned scale, Dvec& out) const;

 private:
  int points_;
  int stages_;
  bool inverse_;
  std::vector<int> bit_reverse_;
  std::vector<std::vector<Cint>> twiddles_;
  std::vector<std::vector<int>> exponents_;
};

// deskew, dc removal, agc and gram-schmidt of both polarizations
class Conditioner {
 public:
  struct Config {
    unsigned skew_int = 0;
    unsigned skew_frac = 0;
    unsigned dc_shift = 10;
    unsigned agc_shift = 10;
    unsigned gs_shift = 10;
  };

  // the agc runs at shift 4, then at shift 6, for the updates of its gear after a reset, then at AGC_SHIFT
  static const int kGearWords = 256;
  static const int kGearFastWords = 192;
  static const unsigned kGearFastShift = 4;
  static const unsigned kGearSlowShift = 6;

  explicit Conditioner(int syms);
  void reset();
  // lanes xi, xq, yi, yq of 2S samples each, outputs x and y of 2S samples
  void word(const Config& config, const int8_t* const lanes[4], Cvec& x, Cvec& y);
  // high from the word after the last geared agc update, as ic_ready
  bool ready() const { return gear_words_ == 0 || words_ >= gear_words_ + agc_delay_; }
  // a gear of another length for the closed-loop trials, 0 for none
  void set_gear(int words) { gear_words_ = words; }
  // agc gain of a polarization as a number
  double gain(int pol) const { return double(pol_[pol].gain) / double(int64_t(1) << (16 + kGainExtension)); }
  // q gain and orthogonality term of a polarization, and the dc of a lane, as numbers
  double q_gain(int pol) const { return double(pol_[pol].q_gain) / double(int64_t(1) << (15 + kGainExtension)); }
  double ortho(int pol) const { return double(pol_[pol].ortho) / double(int64_t(1) << (15 + kGainExtension)); }
  double dc(int lane) const { return double(dc_[lane]) / 65536.0; }
  // freeze the agc gain, and the dc and gram-schmidt loops, for the sign trial variants
  void hold(bool gain, bool loops) {
    hold_gain_ = gain;
    hold_loops_ = loops;
  }

 private:
  // the loop states carry this many bits below their 18-bit multiplier words
  static const int kGainExtension = 12;

  struct Polarization {
    int64_t gain = int64_t(2048) << kGainExtension;
    int64_t q_gain = int64_t(32768) << kGainExtension;
    int64_t ortho = 0;
  };

  void deskew(const Config& config, int lane, const int8_t* samples, std::vector<int64_t>& out);
  void polarization(const Config& config, int pol, const std::vector<int64_t>& vi, const std::vector<int64_t>& vq,
                    Cvec& out);

  int syms_;
  int log2_samples_;
  int agc_delay_;
  int gear_words_ = kGearWords;
  bool hold_gain_ = false;
  bool hold_loops_ = false;
  int64_t words_ = 0;
  std::vector<int64_t> history_[4];
  int64_t dc_[4] = {0, 0, 0, 0};
  Polarization pol_[2];
  std::vector<int64_t> dc_updates_[4];
  std::vector<Polarization> pol_updates_[2];
  std::vector<unsigned> gain_shifts_[2];
  int64_t gain_before_[2] = {0, 0};
};

// farrow interpolator of the timing unit
class Interpolator {
 public:
  explicit Interpolator(int syms);
  void reset();
  void word(int64_t farrow_mu, const Cvec& x, const Cvec& y, Cvec& out_x, Cvec& out_y, bool* sat);

 private:
  void component(const int64_t weights[4], int p, const std::vector<int64_t>& history, int64_t* out, bool* sat);
  int samples_;
  std::vector<int64_t> history_[4];
};

// godard tone matrix, determinant, tone average, error and both loop filters
class TimingLoop {
 public:
  struct Config {
    bool enable = false;
    unsigned kp = 2;
    unsigned ki = 24;
    unsigned syn_kp = 2;
    unsigned syn_ki = 3;
  };
  struct Detector {
    Cint tone[4];
    Cint det;
    int64_t magnitude = 0;
    int64_t error = 0;
  };
  // what the lock rule of one block reads, with tr_tone and the tone average as they stand
  // on the clock the error of the block is formed, three and two blocks behind it
  struct LockInput {
    int64_t error = 0;
    int64_t real = 0;
    int64_t average = 0;
    int64_t tone = 0;
  };

  // reciprocal table on the top five bits of the tone average as built, its leading one alone, or an exact division
  enum class Normalization { lead, table, exact };

  explicit TimingLoop(int syms);
  void reset();
  void set_normalization(Normalization normalization) { normalization_ = normalization; }
  // tone pairs from bin low up to but not including bin high, the whole half block by default
  void set_band(int low, int high) {
    band_low_ = low;
    band_high_ = high;
  }
  // table entry for the four bits below the leading one of the tone average, floor(2^12 / (17 + index))
  static int64_t reciprocal(int64_t index) { return 4096 / (17 + index); }
  Detector detect(const Cvec& x, const Cvec& y) const;
  // determinant and magnitude of one tone matrix
  static void determinant(Detector& d);
  // one detector block into the tone average, returns the normalized error
  int64_t error(const Cvec& x, const Cvec& y);
  LockInput lock_input(int64_t error) const;
  // lock rules on one block, with the loop enable and tone minimum of the clock the block reaches
  // the rule, and the limit flag of the last step of the inner loop
  void qualify(bool enable, int64_t tone_min, const LockInput& input);
  bool lock() const { return locked_; }
  int64_t error_average() const { return error_acc_ >> 8; }
  int64_t coherent_average() const { return coherent_acc_ >> kCoherentShift; }
  // coherence tests of the lock rule against the tone average
  bool coherent_enter() const { return coherent_average() > (lock_average_ >> 4); }
  bool coherent_hold() const { return coherent_average() > (lock_average_ >> 5); }
  int64_t last_real() const { return last_real_; }
  int64_t last_imag() const { return last_imag_; }
  // real part of the last determinant with the scale that the error applies to its imaginary part, over 2^14
  double gain() const { return gain_; }
  bool limited() const { return limited_; }
  // one error into the inner loop, which holds its integrator at zero while disabled
  void step(const Config& config, int64_t error);
  void disable();
  int64_t tone() const;
  int64_t average() const { return acc_ >> 4; }
  int64_t farrow_mu() const;
  int64_t integrator() const { return t_; }
  void set_integrator(int64_t t) { t_ = t; }

 private:
  // the error of a block is normalized by the tone average of four blocks earlier
  static const int kNormDelay = 4;
  static const int kCoherentShift = 12;
  // the tone matrix is averaged over the blocks that bring 512 new samples, 8 at the small build and
  // 2 at the large build
  static const int kToneSamples = 512;

  int64_t normalize(int64_t imag, int64_t average);

  int bins_;
  int tone_blocks_;
  int tone_shift_;
  int band_low_ = 0;
  int band_high_ = -1;
  Normalization normalization_ = Normalization::table;
  double gain_ = 0;
  int64_t acc_ = 0;
  std::vector<std::array<Cint, 4>> window_;
  Cint window_sum_[4];
  int window_next_ = 0;
  int64_t averages_[kNormDelay + 1] = {0, 0, 0, 0, 0};
  int64_t t_ = 0;
  int64_t proportional_ = 0;
  int64_t error_acc_ = 0;
  int64_t coherent_acc_ = 0;
  int64_t last_real_ = 0;
  int64_t last_imag_ = 0;
  int64_t run_ = 0;
  int64_t lock_average_ = 0;
  bool locked_ = false;
  bool limited_ = false;
};

// overlap-save block former, forward transform and dispersion multiply
class Dispersion {
 public:
  explicit Dispersion(int syms);
  void reset();
  void set_coefficients(int64_t psnm, bool negate);
  // block former and transforms, false for the first word, which only fills the former
  bool word(unsigned scale, const Cvec& x, const Cvec& y, Cvec& spectrum_x, Cvec& spectrum_y, bool* sat);
  // the last block through a double-precision transform, without the multiply
  void reference(unsigned scale, Dvec& spectrum_x, Dvec& spectrum_y) const;
  void multiply(const Cvec& spectrum, Cvec& out, bool* sat) const;
  const Cvec& coefficients() const { return coef_; }
  const Dvec& exact_coefficients() const { return exact_; }

 private:
  int points_;
  BlockFft fft_;
  bool primed_ = false;
  Cvec last_[2];
  Cvec block_[2];
  Cvec coef_;
  Dvec exact_;
};

// 2x2 butterfly, fold and middle-S inverse transform
class Butterfly {
 public:
  explicit Butterfly(int syms);
  // w holds sets xx, xy, yx, yy of N bins each
  void block(unsigned scale, const Cvec& x, const Cvec& y, const Cvec& w, Cvec& out_x, Cvec& out_y, bool* sat) const;

 private:
  int syms_;
  int points_;
  BlockFft ifft_;
};

// cma, rde and dd error, block gradient and w, v update
class Adaptation {
 public:
  struct Config {
    unsigned format = 0;
    unsigned mu = 10;
    unsigned nu = 0;
    unsigned fft_scale = 0x055;
  };

  struct Moments {
    int64_t energy = 0;
    int64_t first = 0;
    int64_t second = 0;
  };

  // fraction bits that v carries below the lsb of w
  static constexpr int kVFrac = 4;

  explicit Adaptation(int syms);
  int points() const { return points_; }
  void seed();
  static Cint blind_error(const Cint& y, unsigned format, bool rde, bool* sat = nullptr);
  static Cint dd_error(const Cint& y, const Cint& d);
  // error blocks of both polarizations against the input spectra of the same block
  void update(const Config& config, const Cvec& error_x, const Cvec& error_y, const Cvec& spec_x,
              const Cvec& spec_y, bool* sat);
  // the top 16 bits of every w word, sets xx, xy, yx, yy
  void coefficients(Cvec& w) const;
  // restart from observed coefficients, the unseen low bits at the middle of their range
  void load(const Cvec& w);
  // one set of w (0 to 3) or v (4 to 7) read into the constraint transform and taken to taps,
  // from the live store or from a copy of it
  void read_taps(int set, Cvec& taps, bool* sat = nullptr) const { read_taps(set, set < 4 ? w_ : v_, taps, sat); }
  void read_taps(int set, const std::vector<int64_t>& store, Cvec& taps, bool* sat = nullptr) const;
  // taps of one set given as its 16-bit words, the form in which w leaves the unit
  void inverse_taps(const Cvec& spectrum, Cvec& taps, bool* sat = nullptr) const;
  const std::vector<int64_t>& w_words() const { return w_; }
  const std::vector<int64_t>& v_words() const { return v_; }
  // spectrum difference that cuts the taps to the span, after a shift of two taps per step
  void cut_difference(int set, const Cvec& taps, int span, int shift, unsigned scale, std::vector<int64_t>& diff,
                      bool* sat = nullptr) const;
  void add_difference(int set, const std::vector<int64_t>& diff, bool* sat = nullptr);
  // tap energy moments of the four w sets over taps -16 to 15, masked to the span
  static Moments moments(const Cvec taps[4], int span);
  // dgd in symbols from the row moments of the four w sets, the y row moved by skew symbols,
  // negative when a row has no energy
  static double dgd_estimate(const Cvec taps[4], int span, int skew);
  // det w against half the squared norm over eight bins of the 16-bit coefficients
  static bool singular(const Cvec& w, int points, unsigned threshold);
  void reseed_y();
  static int span(unsigned taps) { return taps < 8 ? 8 : taps > 32 ? 32 : int(taps); }

 private:
  int syms_;
  int points_;
  BlockFft fft_;
  BlockFft cons_forward_;
  BlockFft cons_inverse_;
  std::vector<int64_t> w_;
  std::vector<int64_t> v_;
};

}  // namespace front
}  // namespace kb
