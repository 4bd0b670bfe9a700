#pragma once

#include <cstdint>
#include <string>
#include <map>
#include <vector>

#include "channel.h"

namespace kb {

struct FrameResult {
  int64_t index;
  uint64_t sof_cycle;
  int64_t bits;
  int64_t errors;
  double mean_abs_llr;
};

// sees every superframe that the decoder closes, with index -1 when none of
// the transmitted superframes matched it
class FrameObserver {
 public:
  virtual ~FrameObserver() = default;
  virtual void frame(int64_t index, uint64_t sof_cycle, const std::vector<int8_t>& llr) = 0;
};

// takes llr words, finds the transmitted superframe of each sof and counts
// bit errors against it
class Decoder {
 public:
  Decoder(const Transmitter& tx, int syms) : tx_(tx), syms_(syms) {}

  void word(uint64_t cycle, bool sof, const int8_t* llr);
  void close();
  void clear_stats();
  // a superframe cut short by leaving tracking is dropped, as the interface asks of a decoder
  void forget_alignment() {
    close();
    locked_ = false;
  }

  int64_t words = 0;
  int64_t sofs = 0;
  int64_t headless_words = 0;
  int64_t framing_errors = 0;
  int64_t pad_errors = 0;
  int64_t unmatched = 0;
  int64_t realigned = 0;
  int64_t bits = 0;
  int64_t errors = 0;
  int64_t zero_llrs = 0;
  double signed_llr_sum = 0;
  // dm_snr of the current word, set before word()
  uint32_t noise = 0;
  // payload bits counted, by the dm_snr that scaled them
  std::map<uint32_t, int64_t> noise_bits;
  uint64_t first_word_cycle = 0;
  uint64_t last_word_cycle = 0;
  std::vector<int64_t> lane_bits;
  std::vector<int64_t> lane_errors;
  std::vector<FrameResult> frames;
  std::vector<std::string> notes;
  FrameObserver* observer = nullptr;

  double ber() const { return bits ? double(errors) / bits : 1.0; }
  // mean qpsk llr toward the sent bit over the counted bits, each scaled by
  // its own dm_snr, for a received part with noise variance true_noise
  double expected_llr_mean(double true_noise) const;

 private:
  void evaluate();
  int64_t count_errors(const Superframe& sf, bool tally);

  const Transmitter& tx_;
  int syms_;
  bool in_frame_ = false;
  bool locked_ = false;
  int64_t last_index_ = -1;
  uint64_t sof_cycle_ = 0;
  std::vector<int8_t> record_;
  std::vector<uint32_t> record_noise_;
  int record_words_ = 0;
};

}  // namespace kb
