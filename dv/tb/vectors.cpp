#include <cstdio>
#include <cstdlib>
#include <random>
#include <string>
#include <sys/stat.h>
#include <vector>

#include "channel.h"
#include "kb_model.h"
#include "kb_params.h"
#include "kb_regfile.h"

using namespace kb;

static std::string dir;

template <class T>
static void dump(const std::string& name, const std::vector<T>& v) {
  FILE* f = std::fopen((dir + "/" + name).c_str(), "wb");
  if (!f || std::fwrite(v.data(), sizeof(T), v.size(), f) != v.size()) {
    std::fprintf(stderr, "cannot write %s\n", name.c_str());
    std::exit(1);
  }
  std::fclose(f);
}

static void dump_frames(int syms, FILE* meta) {
  for (int fmt = 0; fmt < 3; fmt++) {
    FrameConfig cfg;
    cfg.syms = syms;
    cfg.sf_words = 64;
    cfg.train_words = 4;
    cfg.pilot_k = 24;
    cfg.format = fmt;
    std::mt19937_64 rng(100 + fmt);
    std::vector<cplx> sym;
    std::vector<uint8_t> bits;
    std::vector<int8_t> words;
    std::vector<uint8_t> sof;
    std::vector<int8_t> llrs_in;
    for (int n = 0; n < 2; n++) {
      Superframe sf = make_superframe(cfg, rng);
      for (int p = 0; p < 2; p++) sym.insert(sym.end(), sf.sym[p].begin(), sf.sym[p].end());
      bits.insert(bits.end(), sf.bits.begin(), sf.bits.end());
      std::vector<int> llr(cfg.data_bits());
      for (auto& v : llr) {
        v = int(rng() % 255) - 127;
        llrs_in.push_back(int8_t(v));
      }
      for (const LlrWord& w : pack_superframe(cfg, llr)) {
        sof.push_back(w.sof);
        for (int v : w.llr) words.push_back(int8_t(v));
      }
    }
    std::string tag = std::to_string(fmt);
    dump("frame_sym_" + tag + ".bin", sym);
    dump("frame_bits_" + tag + ".bin", bits);
    dump("pack_in_" + tag + ".bin", llrs_in);
    dump("pack_words_" + tag + ".bin", words);
    dump("pack_sof_" + tag + ".bin", sof);
    std::fprintf(meta, "frame%d = {'syms': %d, 'sf_words': %d, 'train_words': %d, 'pilot_k': %d, 'format': %d}\n", fmt,
                 syms, cfg.sf_words, cfg.train_words, cfg.pilot_k, fmt);
  }
  std::vector<double> theory;
  for (int fmt = 0; fmt < 3; fmt++)
    for (int db = 0; db <= 24; db++) theory.push_back(theory_ber(fmt, db));
  dump("theory.bin", theory);
}

// adc words, and the clean samples when full is set, for the NumPy channel to reproduce
static void dump_channel(int syms, const char* name, double esn0_db, bool full, int clocks, FILE* meta) {
  FrameConfig cfg;
  cfg.syms = syms;
  cfg.sf_words = 64;
  cfg.train_words = 4;
  cfg.pilot_k = 32;
  ChannelConfig cc;
  cc.baud = syms * 384e6;
  cc.esn0_db = esn0_db;
  cc.seed = 5;
  if (full) {
    cc.cd_psnm = 4000;
    cc.dgd_symbols = 1.5;
    cc.sop_rate = 2e6;
    cc.fo_hz = 1.1e9;
    cc.sco_ppm = 80;
    cc.skew_int[1] = 1;
    cc.skew_int[2] = 2;
    cc.skew_frac[3] = 0.3;
  } else {
    cc.cd_psnm = 3000;
    cc.dgd_symbols = 0.5;
    cc.fo_hz = 0.3e9;
  }
  Transmitter tx(cfg, 77);
  Channel ch(cc, tx);
  std::vector<double> raw;
  if (full) ch.raw = &raw;
  std::vector<int8_t> adc;
  std::vector<std::vector<int8_t>> lanes(4, std::vector<int8_t>(2 * syms));
  const double t0 = ch.time();
  for (int c = 0; c < clocks; c++) {
    int8_t* p[4] = {lanes[0].data(), lanes[1].data(), lanes[2].data(), lanes[3].data()};
    ch.adc_word(syms, 0, p);
    for (int j = 0; j < 2 * syms; j++)
      for (int l = 0; l < 4; l++) adc.push_back(lanes[l][j]);
  }
  Transmitter replay(cfg, 77);
  std::vector<cplx> sym;
  std::vector<uint8_t> bits;
  const int64_t nsym = int64_t(clocks) * syms + 2048;
  for (int64_t m = 0; m < nsym; m++) {
    cplx s[2];
    replay.symbol(m, s);
    sym.push_back(s[0]);
    sym.push_back(s[1]);
  }
  for (int64_t i = replay.first_stored(); i <= replay.last_started(); i++) {
    const Superframe* sf = replay.superframe(i);
    bits.insert(bits.end(), sf->bits.begin(), sf->bits.end());
  }
  std::string n = name;
  dump(n + "_adc.bin", adc);
  dump(n + "_sym.bin", sym);
  dump(n + "_bits.bin", bits);
  if (full) dump(n + "_raw.bin", raw);
  std::vector<double> sop;
  for (int a = 0; a < 2; a++)
    for (int b = 0; b < 2; b++) {
      sop.push_back(ch.sop_in[a][b].real());
      sop.push_back(ch.sop_in[a][b].imag());
    }
  for (int a = 0; a < 2; a++)
    for (int b = 0; b < 2; b++) {
      sop.push_back(ch.sop_out[a][b].real());
      sop.push_back(ch.sop_out[a][b].imag());
    }
  for (int i = 0; i < 3; i++) sop.push_back(ch.sop_axis()[i]);
  dump(n + "_sop.bin", sop);
  std::fprintf(meta,
               "%s = {'syms': %d, 'clocks': %d, 'baud': %.17g, 'rolloff': %.17g, 'cd_psnm': %.17g, "
               "'dgd_symbols': %.17g, 'sop_rate': %.17g, 'fo_hz': %.17g, 'sco_ppm': %.17g, 'esn0_db': %.17g, "
               "'skew': [%.17g, %.17g, %.17g, %.17g], 't0': %.17g, 'gain': %.17g, 'sf_words': %d, "
               "'train_words': %d, 'pilot_k': %d, 'format': %d}\n",
               name, syms, clocks, cc.baud, cc.rolloff, cc.cd_psnm, cc.dgd_symbols, cc.sop_rate, cc.fo_hz,
               cc.sco_ppm, cc.esn0_db, cc.skew_int[0] + cc.skew_frac[0], cc.skew_int[1] + cc.skew_frac[1],
               cc.skew_int[2] + cc.skew_frac[2], cc.skew_int[3] + cc.skew_frac[3], t0, ch.adc_gain(), cfg.sf_words,
               cfg.train_words, cfg.pilot_k, cfg.format);
}

// field tables of the register model against the masks and resets of the register map
static int check_register_tables(int syms) {
  using namespace vh;
  RegFile regs(syms);
  const struct {
    uint32_t addr;
    uint32_t reset;
    uint32_t mask;
  } map[] = {
      {REG_MODE, REG_MODE_RESET, REG_MODE_MASK},
      {REG_CD, REG_CD_RESET, REG_CD_MASK},
      {REG_FRAME, REG_FRAME_RESET, REG_FRAME_MASK},
      {REG_TRAIN, REG_TRAIN_RESET, REG_TRAIN_MASK},
      {REG_IC_SKEW_INT, REG_IC_SKEW_INT_RESET, REG_IC_SKEW_INT_MASK},
      {REG_IC_SKEW_FRAC, REG_IC_SKEW_FRAC_RESET, REG_IC_SKEW_FRAC_MASK},
      {REG_IC_GAIN, REG_IC_GAIN_RESET, REG_IC_GAIN_MASK},
      {REG_TR_GAIN, REG_TR_GAIN_RESET, REG_TR_GAIN_MASK},
      {REG_EQ, uint32_t(syms > 32 ? REG_EQ_RESET_S128 : REG_EQ_RESET_S32), REG_EQ_MASK},
      {REG_EQ_CONS, REG_EQ_CONS_RESET, REG_EQ_CONS_MASK},
      {REG_FR, REG_FR_RESET, REG_FR_MASK},
      {REG_CPR, REG_CPR_RESET, REG_CPR_MASK},
      {REG_LOSS, REG_LOSS_RESET, REG_LOSS_MASK},
      {REG_TONE, REG_TONE_RESET, REG_TONE_MASK},
      {REG_SETTLE, REG_SETTLE_RESET, REG_SETTLE_MASK},
      {REG_TIMEOUT0, REG_TIMEOUT_RESET, REG_TIMEOUT_MASK},
      {REG_TIMEOUT1, REG_TIMEOUT_RESET, REG_TIMEOUT_MASK},
      {REG_TIMEOUT2, REG_TIMEOUT_RESET, REG_TIMEOUT_MASK},
      {REG_TIMEOUT3, REG_TIMEOUT3_RESET, REG_TIMEOUT3_MASK},
      {REG_FFT_SCALE0, REG_FFT_SCALE0_RESET, REG_FFT_SCALE_MASK},
      {REG_FFT_SCALE1, REG_FFT_SCALE1_RESET, REG_FFT_SCALE_MASK},
      {REG_EQ_ADAPT, REG_EQ_ADAPT_RESET, REG_EQ_ADAPT_MASK},
      {REG_TR_ACQ, REG_TR_ACQ_RESET, REG_TR_ACQ_MASK},
  };
  int bad = 0;
  for (auto& r : map) {
    if (regs.read(r.addr) != r.reset || regs.field_mask(r.addr) != r.mask) {
      std::printf("FAIL register 0x%03x: model reset 0x%08x mask 0x%08x, map 0x%08x 0x%08x\n", r.addr,
                  regs.read(r.addr), regs.field_mask(r.addr), r.reset, r.mask);
      bad++;
    }
  }
  int shadowed = 0;
  for (const RegSpec& r : register_map()) shadowed += r.kind == REG_SHADOW;
  if (shadowed != CFG_REGS - 1) {
    std::printf("FAIL %d shadowed registers in the model, %ld words in the map\n", shadowed, CFG_REGS);
    bad++;
  }
  return bad;
}

int main(int argc, char** argv) {
  if (argc < 3) {
    std::fprintf(stderr, "usage: kb_vectors DIR SYMS\n");
    return 2;
  }
  dir = argv[1];
  int syms = std::atoi(argv[2]);
  mkdir(dir.c_str(), 0755);
  FILE* meta = std::fopen((dir + "/meta.py").c_str(), "w");
  dump_frames(syms, meta);
  dump_channel(syms, "clean", 60, true, 48, meta);
  dump_channel(syms, "noisy", theory_esn0_db(FMT_QPSK, 1e-2), false, 3200, meta);
  std::fclose(meta);
  std::printf("vectors written to %s\n", dir.c_str());
  return check_register_tables(syms) ? 1 : 0;
}
