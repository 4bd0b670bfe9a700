#pragma once

#include <complex>
#include <cstdint>
#include <vector>

namespace kb {

typedef std::complex<double> cplx;

enum Format { FMT_QPSK = 0, FMT_QAM16 = 1, FMT_QAM64 = 2 };
enum Tag { TAG_PAYLOAD = 0, TAG_PILOT = 1, TAG_TRAIN = 2 };

struct FrameConfig {
  int syms = 32;
  int sf_words = 128;
  int train_words = 4;
  int pilot_k = 32;
  int format = FMT_QPSK;

  int sf_symbols() const { return sf_words * syms; }
  int train_symbols() const { return train_words * syms; }
  int payload_symbols() const { return sf_symbols() - train_symbols(); }
  int pilots() const { return (payload_symbols() + pilot_k - 1) / pilot_k; }
  int data_symbols() const { return payload_symbols() - pilots(); }
  int bits_per_dim() const;
  int bits_per_symbol() const { return 2 * bits_per_dim(); }
  int bits_per_time() const { return 2 * bits_per_symbol(); }
  int data_bits() const { return data_symbols() * bits_per_time(); }
  int llr_per_word() const { return 12 * syms; }
  int words_per_sf() const {
    return (data_bits() + llr_per_word() - 1) / llr_per_word();
  }
};

int bits_per_dim(int format);
double format_scale(int format);

// training and pilot sequence generator, one per polarization
class Lfsr {
 public:
  explicit Lfsr(int pol) : pol_(pol), state_(0x7fff) {}
  void load() { state_ = 0x7fff; }
  int step();
  uint16_t state() const { return state_; }

 private:
  int pol_;
  uint16_t state_;
};

// known QPSK value as carried inside the receiver: bit 0 sign of I, bit 1 sign of Q
struct KnownSymbols {
  std::vector<uint8_t> train;
  std::vector<uint8_t> pilot;
};
KnownSymbols known_symbols(const FrameConfig& cfg, int pol);
cplx qpsk_from_ref(uint8_t ref);

// symbol kind of every position in a superframe, per polarization
std::vector<uint8_t> superframe_tags(const FrameConfig& cfg);

// gray mapping per dimension
int pam_level(int bpd, const uint8_t* bits);
cplx map_symbol(int format, const uint8_t* bits);

// max-log llrs of one received symbol, positive for a bit of 0, in units of
// squared distance on the unit-power constellation times scale
void maxlog_llr(int format, cplx y, double scale, double* llr);

// one superframe of transmitted symbols for both polarizations
struct Superframe {
  FrameConfig cfg;
  std::vector<cplx> sym[2];
  std::vector<uint8_t> bits;  // data bits in llr bus order
};
template <class Rng>
Superframe make_superframe(const FrameConfig& cfg, Rng& rng);

// payload packing into llr words
struct LlrWord {
  bool sof = false;
  std::vector<int> llr;
};
std::vector<LlrWord> pack_superframe(const FrameConfig& cfg,
                                     const std::vector<int>& llrs);

// mean of a QPSK llr times the sign of its bit, at noise power n relative to
// unit symbol power, for llrs in quarter nats saturated to 8 bits, scaled for
// the noise power given as applied (n itself where it is left out)
double qpsk_llr_mean(double noise);
double qpsk_llr_mean(double noise, double applied);

// bit error rate of nearest-point decisions on Gray square qam in awgn
double theory_ber(int format, double esn0_db);
double theory_esn0_db(int format, double ber);

}  // namespace kb

#include "kb_model_impl.h"
