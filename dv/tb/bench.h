#pragma once

#include <cstdint>
#include <functional>
#include <map>
#include <string>
#include <vector>

#include "channel.h"
#include "decoder.h"
#include "kb_regfile.h"
#include "sim.h"

namespace kb {

struct Options {
  std::string test;
  std::string case_file;
  uint64_t seed = 1;
  uint64_t pclk_ps = 9973;
  int trials = 1;
  int64_t symbols = 0;
  int64_t trace = 0;
};

struct Setup {
  FrameConfig frame;
  ChannelConfig channel;
  std::map<std::string, int64_t> fields;
  int frames = 4;
  int64_t acq_symbols = 500000;
  double penalty_db = 1.0;
  int64_t max_errors = -1;
  int change_format = -1;
  bool cd_unknown = false;
  std::string sweep;
  std::vector<double> sweep_values;
  std::vector<std::string> plusargs;

  // per-run draws of the dispersion tests
  std::vector<double> adc_levels;
  double fo_draw_hz = 0;
  bool sco_draw_sign = false;
  bool sample_phase_draw = false;
  double cd_draw_psnm = 0;
  int draws = 0;
};

Setup load_case(const std::string& path, int syms, uint64_t seed);

class Bench {
 public:
  Bench(int argc, char** argv, const Options& opt, const Setup& setup);

  void power_on();
  bool program(bool commit_and_wait = true);
  bool commit();
  bool commit_idle();
  bool enable();
  uint32_t status();
  bool wait_tracking(int64_t budget_symbols, int64_t* symbols_taken);
  bool wait_frames(int frames, int64_t budget_symbols);
  bool check_stream(const char* phase, bool check_ber);
  std::string seq_name(int state) const;
  bool top_irq() { return sim.top()->irq; }

  Setup setup;
  Sim sim;
  Transmitter tx;
  Channel ch;
  Decoder dec;
  RegFile regs;
  int last_seq = -1;
  // clock of every change of STATUS.SEQ that status() has seen, with the new state
  std::vector<std::pair<uint64_t, int>> seq_changes;
  uint64_t enable_cycle = 0;
  // synthesizer update count when wait_tracking last saw tracking
  uint64_t tracking_update = 0;
  // clock before the last status read that showed no tracking
  uint64_t last_not_tracking = 0;
  int64_t trace = 0;
};

const std::map<std::string, std::function<int(int, char**, const Options&)>>& test_table();

}  // namespace kb
