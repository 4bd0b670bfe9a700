#pragma once

namespace kb {

template <class Rng>
Superframe make_superframe(const FrameConfig& cfg, Rng& rng) {
  Superframe sf;
  sf.cfg = cfg;
  const int n = cfg.sf_symbols();
  const int bps = cfg.bits_per_symbol();
  const std::vector<uint8_t> tags = superframe_tags(cfg);
  KnownSymbols known[2] = {known_symbols(cfg, 0), known_symbols(cfg, 1)};
  sf.sym[0].resize(n);
  sf.sym[1].resize(n);
  sf.bits.reserve(cfg.data_bits());

  int pilot = 0;
  uint8_t bits[6];
  for (int i = 0; i < n; i++) {
    if (tags[i] == TAG_TRAIN) {
      for (int p = 0; p < 2; p++) sf.sym[p][i] = qpsk_from_ref(known[p].train[i]);
    } else if (tags[i] == TAG_PILOT) {
      for (int p = 0; p < 2; p++) sf.sym[p][i] = qpsk_from_ref(known[p].pilot[pilot]);
      pilot++;
    } else {
      for (int p = 0; p < 2; p++) {
        uint64_t r = rng();
        for (int b = 0; b < bps; b++) {
          bits[b] = (r >> b) & 1;
          sf.bits.push_back(bits[b]);
        }
        sf.sym[p][i] = map_symbol(cfg.format, bits);
      }
    }
  }
  return sf;
}

}  // namespace kb
