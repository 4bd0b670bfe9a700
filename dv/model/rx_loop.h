#pragma once

#include <complex>
#include <cstdint>
#include <deque>
#include <map>
#include <string>
#include <vector>

#include "channel.h"
#include "decoder.h"
#include "rx_back.h"
#include "rx_front.h"
#include "stage_snr.h"

namespace kb {

enum SeqState {
  SEQ_IDLE = 0,
  SEQ_WAIT_CFG = 1,
  SEQ_CD_POS = 2,
  SEQ_CD_NEG = 3,
  SEQ_TIMING = 4,
  SEQ_CMA = 5,
  SEQ_FRAME = 6,
  SEQ_FREQ = 7,
  SEQ_PHASE = 8,
  SEQ_SWITCH = 9,
  SEQ_TRACK = 10
};

const char* seq_name(int state);

// algorithm changes tried against the specification, all off by default
struct Variants {
  // seed band of the direct sets in bins (the specification's 9N/32 when 0)
  int seed_bins = 0;
  // seed band centred on the frequency offset the channel applies, in bins
  bool seed_centred = false;
  // fourth-moment gate on ea_conv: re-seed when E|y|^4/(E|y|^2)^2 exceeds this at the end of CMA
  double kurtosis_gate = 0;
  // hold the CMA step while the gate is exceeded instead of re-seeding
  bool gate_hold = false;
  // timing gains used in the timing step and the CMA step only, 0 keeps the field
  int acq_tr_kp = 0;
  int acq_tr_ki = 0;
  // end the timing gains above at timing lock rather than at the end of the CMA step
  bool acq_tr_lock = false;
  // synthesizer gains in the timing step only, -1 keeps the field (0 is a shift of 0)
  int acq_syn_kp = -1;
  int acq_syn_ki = -1;
  // timing error normalization, 0 for the leading one, 1 for the reciprocal table as built, 2 for exact division
  int tr_norm = 1;
  // CMA step shift used for the CMA step only, 0 keeps MU
  int acq_mu = 0;
  // timing lock rule with its run of blocks and its error bound changed, 0 keeps 1,024 and 4,096
  int lock_run = 0;
  int lock_error = 0;
  // fall bound of the settling rule as a power of two (the specification's 4 when 0)
  int fall_log2 = 0;
  // settling window in blocks (512 when 0)
  int window = 0;
  // a failed step after timing lock goes back to CMA with a fresh seed instead of the dispersion trials
  bool fallback = false;
  // failures sent back to CMA before the next one restarts from the dispersion trials
  int fallback_limit = 2;
  // CMA quality gate on the normalized fourth moment of each output, per format, 0 leaves the format ungated
  double cma_gate[3] = {0, 0, 0};
  // words of the conditioner's agc gear, -1 keeps the design's and 0 runs without a gear
  int agc_gear = -1;
  // conditioner held through the dispersion step while ic_ready is high, 1 for the agc gain, 2 for the dc and
  // gram-schmidt loops as well
  int sign_hold = 0;
  // trials of the dispersion step, alternating from the programmed sign, with the tone means of each sign compared
  int sign_trials = 2;
  // trial tone from the tone pairs within this many bins of the band edge at a quarter of the block, 0 for all
  int sign_band = 0;
  // clocks of cd_ready before the tone sum starts, -1 for half the settle time
  int sign_skip = -1;
  // tone sums compared after division by the square of the conditioner power over their windows
  bool sign_norm = false;
  // margin of the negative sign as a right shift of the programmed sum, 3 for an eighth
  int sign_margin = 3;
  // sign decided by the angle of the products of neighbouring per-bin tone determinants, the negative sign
  // needing an angle this many radians smaller, 0 for the tone sums
  double sign_slope = 0.2;
  // CD_PSNM magnitude from which the tone sums decide again, 0 for 4,000 ps/nm at the small build and
  // 2,000 at the large one, where the angle of the wrong sign wraps near 3,450 ps/nm
  int64_t sign_slope_limit = 0;
  // determinant products in integers as the design forms them, with the determinant rounded by this shift, and
  // the sign decided on their window sums as the sequencer does it; false for double precision
  bool sign_fixed = true;
  int sign_det_shift = 6;
};

// 2x2 butterfly and its adaptation in double precision, in the LSB units of the integer unit models but
// without their rounding and saturation
class DoubleEqualizer {
 public:
  typedef std::vector<std::complex<double>> Dvec;
  explicit DoubleEqualizer(int syms);
  void seed();
  void block(unsigned scale, const front::Cvec& x, const front::Cvec& y, Dvec out[2]) const;
  static std::complex<double> blind_error(std::complex<double> y, unsigned format, bool rde);
  void update(unsigned mu, unsigned nu, unsigned scale, const Dvec error[2], const front::Cvec& spec_x,
              const front::Cvec& spec_y);
  // w rounded to the 13 fraction bits of ea_w, for the tests that read it
  void coefficients(front::Cvec& w) const;
  // sets 4 to 7 are the rate term V
  void taps(int set, Dvec& out) const;
  // cut every set of W and V to the span after a shift of two taps per step
  void constrain(int span, int shift);
  void reseed_y();

 private:
  int syms_;
  int points_;
  front::BlockFft half_forward_;
  front::BlockFft half_inverse_;
  front::BlockFft forward_;
  front::BlockFft inverse_;
  Dvec w_;
  Dvec v_;
};

struct LoopSetup {
  FrameConfig frame;
  ChannelConfig channel;
  std::map<std::string, int64_t> fields;
  int frames = 4;
  int64_t acq_symbols = 500000;
  double penalty_db = 1.0;
  bool cd_unknown = false;
  // offset drawn per run within this bound, and the clock offset's sign drawn per run, as the harness does
  double fo_draw_hz = 0;
  bool sco_draw_sign = false;
  // equalizer and adaptation in double precision, the rest of the chain bit-exact
  bool double_equalizer = false;
  // clocks from an equalizer word to the DD update that it yields
  int dd_delay = 67;
  // end the run after this many sign decisions, 0 to run on
  int sign_stop = 0;
  // restart the sequencer from the dispersion trials at this clock, as an underrun does, 0 for none
  int64_t restart_at = 0;
  Variants variants;
};

LoopSetup load_loop_case(const std::string& path, int syms, uint64_t seed);

// statistics of one equalizer output, over a window of words
struct OutputStats {
  double power = 0;
  double cma_cost = 0;
  double kurtosis = 0;
};

struct EqualizerStats {
  OutputStats out[2];
  double cross = 0;
  // det W against the norm over every bin, mean and lowest, and the test of the specification
  double det_mean = 0;
  double det_low = 0;
  bool singular = false;
  // tap energy outside the span against the whole
  double outside = 0;
  // share of the input signal energy in bins where a row of W is 10 dB or more below its peak
  double blocked[2] = {0, 0};
  // band of the signal and of each row of W, lowest and highest bin at -10 dB, in units of the symbol rate
  double signal_band[2] = {0, 0};
  double row_band[2][2] = {{0, 0}, {0, 0}};
  // share of each output's power that comes from the transmitted X and Y symbols
  double share[2][2] = {{0, 0}, {0, 0}};
  double share_next[2][2] = {{0, 0}, {0, 0}};
  int lag[2][2] = {{0, 0}, {0, 0}};
  // source of each output per band (X, Y, + mixed), and the share of its coherent power from the other polarization
  std::string band_map[2];
  double other_share[2] = {0, 0};
  double convergence_level = 0;
  double dgd = -1;
};

struct StepEnd {
  int64_t clock;
  int state;
  int next;
};

// one dispersion trial: its sign, tone sum and tone floor, and the conditioner output power over its tone window
struct TrialTone {
  int64_t clock;
  bool negative;
  double tone;
  double floor;
  double power[2];
  // tone of the same blocks with the multiply, tone matrix and determinant in double precision
  double exact;
  // conditioner state over the window, means per polarization, and its change from the first clock to the last
  double gain[2];
  double gain_change[2];
  double q_gain[2];
  double ortho[2];
  double dc_change;
  // sum over the window of the products of neighbouring per-bin tone determinants
  std::complex<double> slope;
  // the same with the trace of the product of neighbouring tone matrices in place of the determinants
  std::complex<double> trace;
  // the determinant products in integers, and whether a word of them saturated
  std::complex<double> fixed;
  bool saturated;
};

// one decision of the dispersion step from the tone sums of each sign over all its rounds
struct SignDecision {
  int64_t clock;
  bool negative;
  // the same rule on the double-precision tone sums or slope
  bool exact_negative;
  // negative against programmed sum, in the sequencer's arithmetic and in double precision
  double ratio;
  double exact_ratio;
  double power_ratio;
};

struct LoopResult {
  std::vector<StepEnd> steps;
  std::vector<TrialTone> trials;
  std::vector<SignDecision> signs;
  int64_t track_clock = -1;
  // first clock of the timing step with the synthesizer word within 2 ppm of the clock offset
  int64_t pull_in_clock = -1;
  // timing detector gain in the timing step, the largest and the last mean of 256 blocks
  double tr_gain_peak = 0;
  double tr_gain_last = 0;
  int restarts = 0;
  int fallbacks = 0;
  int refusals = 0;
  int timeouts = 0;
  int losses = 0;
  int reseeds = 0;
  int shifts = 0;
  int faults = 0;
  std::vector<EqualizerStats> cma_starts;
  std::vector<EqualizerStats> cma_ends;
  EqualizerStats final_stats;
  int64_t bits = 0;
  int64_t errors = 0;
  int64_t frames = 0;
  std::vector<FrameResult> frame_results;
  double llr_mean = 0;
  double llr_model = 0;
  // pilots at the demapper input in tracking, in units of the symbol power
  int64_t pilots = 0;
  double pilot_gain = 0;
  double pilot_spread = 0;
  double pilot_error = 0;
  uint32_t noise = 0;
  int32_t synth_word = 0;
  double synth_target = 0;
  int32_t fr_freq = 0;
  int final_state = 0;
  bool flags[5] = {false, false, false, false, false};
  int cd_neg = 0;
  bool swap = false;
  bool conj[2] = {false, false};
  std::vector<StageFrame> stages;
};

class Receiver {
 public:
  Receiver(const LoopSetup& setup, uint64_t seed);
  ~Receiver();
  // runs until tracking has decoded the case's frames or the clock limit
  LoopResult run(int64_t clock_limit, bool verbose, int64_t trace = 0);

 private:
  struct Update {
    int64_t clock;
    unsigned generation;
    bool dd;
    front::Cvec error[2];
    DoubleEqualizer::Dvec exact[2];
    front::Cvec spectrum[2];
  };
  struct EqWord {
    int64_t clock = -1;
    front::Cvec symbols[2];
    DoubleEqualizer::Dvec exact[2];
    front::Cvec spectrum[2];
  };
  struct Origin {
    int64_t index[2][128];
    int stream[2];
    bool conj[2];
  };

  int64_t field(const char* name) const;
  void clock_front();
  void clock_equalizer(const front::Cvec& spec_x, const front::Cvec& spec_y);
  void constraint_pass();
  void read_taps(int set, front::Cvec& taps) const;
  void convergence(const front::Cvec error[2]);
  void clock_back(const front::Cvec& out_x, const front::Cvec& out_y);
  void decisions(const BackWord& cpr_out, const BackWord& fs_word, const Origin& origin);
  void pilot_statistics(const BackWord& cpr_out);
  void dd_errors();
  void cpr_lock_rule(const BackWord& cpr_out);
  void sequencer();
  void enter(int state);
  void restart(bool loss);
  void clear_window();
  void clear_rounds();
  void exact_tone(unsigned scale);
  void fixed_slope(const front::Cvec& x, const front::Cvec& y);
  void fail(bool loss, bool keep_timing);
  void seed_equalizer();
  EqualizerStats measure(bool full = true);
  void report(const char* what, const EqualizerStats& s) const;

  LoopSetup setup_;
  int syms_;
  int points_;
  Transmitter tx_;
  Channel channel_;
  Decoder decoder_;
  bool verbose_ = false;

  front::Conditioner conditioner_;
  front::Interpolator farrow_;
  front::Dispersion dispersion_;
  front::TimingLoop timing_;
  front::TimingLoop band_tone_;
  front::Butterfly butterfly_;
  front::Adaptation adaptation_;
  DoubleEqualizer exact_;
  FrameSync frame_sync_;
  FreqRecovery freq_;
  CarrierPhase phase_;
  Demapper demapper_;
  StageSnr stages_;

  int64_t clock_ = 0;
  double synth_lag_ = 0;
  int64_t synth_wi_ = 0;
  int64_t synth_word_ = 0;
  int synth_period_ = 0;
  // proportional shift of the synthesizer loop on the last clock, -1 while disabled
  int synth_kp_ = -1;
  int synth_shift_ = 0;
  int timing_delay_ = 0;
  std::vector<int64_t> timing_errors_;
  double timing_gain_sum_ = 0;
  int timing_gain_blocks_ = 0;
  // the lock rule of the timing chapter with the variant's constants
  int64_t lock_error_acc_ = 0;
  int64_t lock_coherent_acc_ = 0;
  int64_t lock_run_ = 0;
  bool lock_variant_ = false;
  std::vector<int8_t> lane_data_[4];

  // dispersion bank
  bool cd_neg_ = false;
  int64_t cd_psnm_ = 0;
  int64_t cd_ready_at_ = -1;
  bool cd_ready_ = false;

  // adaptation
  unsigned mode_ = 0;
  unsigned generation_ = 0;
  int64_t hold_until_ = 0;
  std::deque<Update> updates_;
  int64_t blocks_since_pass_ = 0;
  int64_t pass_busy_until_ = -1;
  int pending_shift_ = 0;
  int entry_blocks_ = 0;
  bool conv_ = false;
  bool conv_latched_ = false;
  bool conv_seen_low_ = false;
  double conv_level_ = 65536;
  int64_t conv_window_sum_ = 0;
  int conv_window_blocks_ = 0;
  int conv_windows_ = 0;
  int64_t conv_lowest_ = 0;
  int conv_settled_ = 0;
  bool singular_pulse_ = false;
  bool center_fault_ = false;
  front::Cvec w_;

  // equalizer words, by block number
  std::deque<EqWord> eq_words_;
  int64_t eq_blocks_ = 0;
  std::vector<std::vector<front::Cint>> eq_symbols_;
  std::vector<std::vector<front::Cint>> dd_symbols_;
  std::vector<std::vector<char>> dd_known_;
  static const int kSymbolRing = 1 << 14;

  // back end
  bool fs_en_ = false, fr_en_ = false, cpr_en_ = false, dm_en_ = false;
  bool have_cpr_origin_ = false;
  BackWord held_fs_word_;
  Origin held_origin_;
  bool cpr_lock_ = false;
  int64_t pilot_count_ = 0;
  double pilot_projection_ = 0;
  double pilot_power_ = 0;
  double pilot_error_ = 0;
  int64_t cpr_known_[2] = {0, 0};
  int64_t lock_count_[2] = {0, 0};
  double lock_sum_[2] = {0, 0};
  bool lock_ok_[2] = {false, false};
  int pherr_count_ = 0;
  int64_t pherr_last_ = -1;
  int pherr_num_ = 0;
  int sing_count_ = 0;
  int64_t sing_last_ = -1;
  std::vector<LlrWord> llr_words_;

  // sequencer
  int state_ = SEQ_CD_POS;
  int64_t step_start_ = 0;
  int64_t settle_ = 0;
  double tone_sum_ = 0;
  double tone_min_sum_ = 0;
  double trial_power_[2] = {0, 0};
  double ic_power_[2] = {0, 0};
  // window sums of the trial diagnostics: exact tone, gain, q gain, orthogonality, and the state at the window start
  double exact_sum_ = 0;
  double exact_tone_ = 0;
  double trial_gain_[2] = {0, 0};
  double trial_q_gain_[2] = {0, 0};
  double trial_ortho_[2] = {0, 0};
  double window_gain_[2] = {0, 0};
  double window_dc_[4] = {0, 0, 0, 0};
  // double-precision tone path: window of tone matrices and the magnitude average
  std::complex<double> exact_window_[8][4];
  int exact_next_ = 0;
  double exact_acc_ = 0;
  std::vector<std::complex<double>> bin_tone_;
  int bin_blocks_ = 0;
  std::complex<double> bin_slope_;
  bool bin_fresh_ = false;
  std::complex<double> slope_sum_;
  std::complex<double> bin_trace_;
  std::complex<double> trace_sum_;
  std::vector<front::Cint> fixed_bins_;
  int fixed_blocks_ = 0;
  front::Cint fixed_slope_;
  bool fixed_fresh_ = false;
  bool fixed_saturated_ = false;
  std::complex<double> fixed_sum_;
  int64_t fixed_window_re_ = 0;
  int64_t fixed_window_im_ = 0;
  int64_t round_fixed_[2][2] = {{0, 0}, {0, 0}};
  // sums of each sign over the rounds of the dispersion step, programmed first
  int sign_round_ = 0;
  double round_tone_[2] = {0, 0};
  double round_floor_[2] = {0, 0};
  double round_exact_[2] = {0, 0};
  double round_power_[2] = {0, 0};
  int round_count_[2] = {0, 0};
  std::complex<double> round_slope_[2];
  std::complex<double> round_exact_slope_[2];
  double pos_tone_ = 0;
  bool pos_reached_ = false;
  bool chosen_neg_ = false;
  int failures_ = 0;

  // output statistics over the last words
  std::deque<std::vector<double>> word_stats_;
  double input_band_[512];
  std::deque<std::vector<front::Cint>> recent_out_[2];
  std::deque<int64_t> recent_clock_;

  LoopResult result_;
};

}  // namespace kb
