# Kinabalu-DSP

Kinabalu-DSP is the receive DSP of a dual-polarization coherent optical
receiver for DP-QPSK, DP-16QAM and DP-64QAM. It takes four 8-bit ADC lanes
at two samples per symbol and delivers max-log soft bits to the FEC decoder,
with dispersion, polarization, timing, frequency and phase recovered on chip.
The RTL is Verilog-2005 and covers two products from one source through the
parameter `SYMS_PER_CLK`.

```
 ADC XI XQ YI YQ (8 bit, 2S samples per lane per clock)
   |
 kb_ic   deskew, DC removal, AGC, Gram-Schmidt
 kb_tr   Farrow interpolator <----------- Godard detector, PI loops --> synth_word
 kb_cd   block former, FFT (N), dispersion multiply --+ spectrum
 kb_eq   2x2 butterfly W(k), fold, IFFT (N/2) <------ kb_ea  CMA, RDE, DD adaptation
 kb_fs   frame sync, swap, conjugation, lane alignment
 kb_fr   coarse and fine frequency, parallel NCO
 kb_cpr  blind phase search, unwrap, pilots, slips
 kb_dm   max-log LLRs, SNR scaling, packing --> llr_valid, llr_sof, llr_data
   |
 kb_ctl  APB4 registers, shadow sets, sequencer, monitors <--> APB4, irq (pclk domain)
```

## Features

- Two builds: 32 symbols per clock (12.288 GBd) and 128 symbols per clock
  (49.152 GBd) at 384 MHz, with 128- and 512-point overlap-save blocks.
- Input conditioner with per-lane integer and fractional deskew, DC removal,
  AGC and Gram-Schmidt I/Q correction.
- Fully parallel radix-2^2 FFT at one block per clock with a scale bit per
  stage, shared by dispersion compensation and the equalizer.
- Dispersion compensation with CORDIC-generated coefficients and a sign trial
  for spectrally inverted front ends, decided on the phase slope of the
  timing tone across the band below a dispersion limit and on the tone
  magnitude above it.
- Godard timing detector on a polarization-independent tone, Farrow
  interpolator and a second loop that drives the sampling-clock synthesizer.
- 2x2 frequency-domain MIMO equalizer adapted by CMA, RDE or DD LMS with an
  optional rate term.
- Frame synchronizer with swap, conjugation and per-polarization lane
  alignment. Coarse, long-lag and pilot-aided frequency recovery with an exact
  parallel NCO.
- Blind phase search with 8 to 32 angles, parallel unwrap, pilot anchoring and
  cycle-slip correction from a slip buffer.
- Max-log demapper for all three formats, scaled by a pilot SNR estimate.
- APB4 register file with shadow registers that switch on a frame boundary,
  an acquisition sequencer with a timeout on every step, and monitors.

## Builds and dispersion range

| | Small build | Large build |
|---|---|---|
| `SYMS_PER_CLK` | 32 | 128 |
| Overlap-save block | 128 | 512 |
| Symbol rate at 384 MHz | 12.288 GBd | 49.152 GBd |
| Dispersion range (programmable, 32-tap span) | ±12,000 ps/nm | ±5,000 ps/nm |

The range follows from the overlap: the dispersion spread plus the equalizer
span must fit in 2S samples, at 1550 nm and roll-off 0.1. The register limit
is the 32-tap figure at every span.

## Layout

| Folder | Contents |
|---|---|
| `rtl/` | RTL, with `kb_rx.f` (sources), `kb_rx_small.f`, `kb_rx_large.f` (per build) and `macros.f` (simulation models of the memory macros) |
| `rtl/include/` | Localparam include files: build sizes, widths, encodings, register map |
| `sw/kb_regs.h` | Register header for software |
| `dv/unit/` | Unit testbenches, one folder per test, with their NumPy models |
| `dv/tb/`, `dv/model/`, `dv/py/` | Top-level C++ Verilator testbench, C++ reference model, NumPy model |
| `dv/tests/cases/` | Test inputs written for this project |
| `dv/checkers/` | SystemVerilog checkers bound from outside the RTL |
| `dv/mutants/` | Mutant table and the scripts that draw and run it |
| `doc/` | Specification in reStructuredText, starting at `doc/index.rst` |
| `syn/` | Lint and elaboration scripts, flow configuration and SDC |

## Running

The test command is `make ci`. It runs `lint` and `elab` beside the unit
tests, then the top-level tests with the proofs beside them, then the
coverage of both test sets and the mutants, and fails if any of them fails.
`.ci/run` installs what is missing (SciPy from PyPI, Debian packages for any
missing tool) and calls it. The targets are:

| Target | What it runs |
|---|---|
| `make lint` | Verilator `-Wall` and slang on both builds |
| `make elab` | Yosys (slang frontend) on the small build, each unit on its own and then the top's connections and cross-unit loops: no latch, loop, undriven, open or multiply driven net |
| `make test` | Every unit test in `dv/unit` and the default top-level tests of `dv/tb` |
| `make mutants` | The 53 rows of `dv/mutants/mutants.tsv` against their unit tests |
| `make formal` | The SymbiYosys proofs of `dv/formal/jobs.txt`, four at a time |
| `make coverage` | Line, branch and functional coverage of the last `make test`, per unit and per bin, against `dv/coverage_reasons.txt` and `dv/coverage_bins.txt` |
| `make unit T=<name>` | One unit test |
| `make elab-large` | The Yosys checks on the large build, outside CI because several units need more memory and time than CI has |
| `make -C dv/tb corners`, `long`, `large` | Top-level corner cases, long target runs, the large-build run (which needs `clang++-14`), outside CI |
| `make -C dv/tb awgn` | The fixed-point accuracy sweep of the design, the closed-loop model and the NumPy receiver, outside CI and also run at the end of `long` |
| `make -C dv/tb tracking` | The tracking target: the DD and RDE sweeps and the 4-million-symbol slip run, outside CI |
| `make -C dv/model run CASES="..." SEEDS=...` | Closed-loop model of the whole receiver on the named cases, without the design, outside CI (`ARGS` passes model options) |
| `make synth` | Every entry of `syn/synth_large.txt` at the large build through synthesis and timing, children first, outside CI |
| `make pnr` | Every block of `syn/layout_small.txt` at the small build through detailed route, the routed netlist from X and through its unit test in Icarus, one config and SDC in `syn/`, outside CI |

The whole receiver is far past 40,000 cells, so neither target runs it in
one piece. `make synth` takes the large build bottom up. Each entry of
`syn/synth_large.txt` holds the modules that it names as boxes, and each box
is the Liberty timing model written by the box's own entry, so the paths
across a box are timed in the parent. The top entry is `kb_rx` with every
unit boxed. `make pnr` lays out every unit at the small build, unit by unit,
as the blocks of `syn/layout_small.txt`. A unit too large for one layout run
is split into blocks of its submodules, held as boxes in the same way, or
taken at a reduced size. Both targets fail when a run misses, when a boxed
module has no matching entry, when the synthesis table has no `kb_rx` entry,
and when a unit instance or a module of the design has no layout block. The
physical design chapter (Running the flow) gives the rules. Arrays over 4,096 bits are mapped by
`kb_ram_1r1w` to the ASAP7 register file macros, whose simulation models are
listed in `rtl/macros.f`.

Neither target passes yet. At the small build `kb_ctl`, `kb_cordic`, the
16 x 16-bit `kb_cmul` and `kb_ram_1r1w` with one register file macro are
routed from earlier runs on the present RTL, and `kb_ea_err`,
`kb_ea_center_tap`, `kb_ea_pow_sq`, the 16 x 9-bit `kb_cmul`, `kb_tr_loop`,
`kb_ic_dc` and `kb_cpr_winner` were routed on the present tree. The other
blocks of the layout table have not been routed, some are known to be past
what one layout run can route, and no block with a box has been routed. At
the large build most entries meet 2,604 ps at both corners, but some
entries stop at the time limit of a run, so their parents and `kb_rx` have
no figure. The physical design chapter lists every run, and the known
issues list the misses.

A unit test or top-level test listed in `dv/known_failures.txt` still runs
and is reported, but does not fail `make test`. Each is explained in
`doc/known_issues.rst`.

## Measured results

Each figure names the target that measured it. All are at the small build
unless stated. The figures of the corner list, the fixed-point
accuracy sweep, the acquisition runs of the long list and the tracking
target are from seed 1 on the tree that has the AGC gear and the EQ reset of MU = 7, MU_DD = 8 and
NU = 15, before the change of the dispersion sign trial, where the row
names no other tree.

| Figure | Result | Measured by |
|---|---|---|
| FFT against `numpy.fft`, 64 to 512 points, under the rounding-noise bound of the transform chapter | all stages halved: at most 0.38 LSB rms and 1.60 LSB peak (bound 0.54 to 0.56 rms, 2.85 to 2.93 peak); no stage halved: 0.74 to 2.21 LSB rms and 2.99 to 12.96 LSB peak (bound 1.16 to 3.33 rms, 7.02 to 20.67 peak); every saturation point flagged alone, a halved sum of 65535 included | `make unit T=fft`, `make unit T=fft_large`, `make unit T=fft_halving`, `make unit T=fft_large_halving` |
| CORDIC rotation, 16-bit | at most 1.19 LSB | `make unit T=cordic` |
| Conditioner output with 10 degrees and 3 dB of I/Q imbalance | EVM 1.6 % (X), 2.1 % (Y) | `make unit T=ic_cond` |
| Dispersion and equalizer path at 12,000 ps/nm, W = identity, worst lane against the ideal | -31.8 dB | `make unit T=cdeq_path` |
| CMA on a static channel, random SOP, DGD 2 T, span 16 | cost 0.0008 (model 0.0013) | `make unit T=ea_cma` |
| CMA with the symbol centres on the odd samples, 30 dB, span 16 | cost 0.0023 (model 0.0024, bound 0.020), output power 0.996, `ea_conv` after 5,138 blocks | `make unit T=ea_phase` |
| CMA then DD in DP-16QAM at 30 dB, MU = MU_DD = 8 | output 28.7 dB (model 28.3 dB) | `make unit T=ea_qam` |
| CMA then DD in DP-QPSK at 9 dB, MU = MU_DD = 10, with the DD entry step | 9.33 dB (model 9.31 dB) | `make unit T=ea_entry` |
| DGD monitor on model taps, 0 to a quarter of spans 8, 16 and 32, frame skew up to 4 symbols, free content beyond 0.45 R_s | within 1 T/256 of the rule in floating point, at most 23 T/256 from the DGD | `make unit T=ea_dgd` |
| CMA settling rule on synthetic cost traces | pass | `make unit T=ea_pow` |
| Span constraint pass against the model | taps outside the span at most 2.7e-4, inside within 3.9e-4 | `make unit T=ea_cons` |
| Equalizer update loop delay, CMA and RDE | 32 clocks (budget 40) | `make unit T=ea_ctl` |
| Timing acquisition with a plant model, 20 and plus or minus 100 ppm | lock in 1,250 to 9,000 clocks, mean delay below 0.002 sample | `make unit T=tr_loop` |
| Timing acquisition with a plant model, large build, 0 and plus or minus 20 ppm at the reset gains, 20 ppm at the largest tracking and acquisition gains, and plus or minus 25 ppm at the reset gains | lock in 1,477 to 5,427 clocks up to 20 ppm and 10,463 to 11,329 clocks at 25 ppm, mean absolute delay at most 0.0008 sample, word within 8 LSB of the offset | `make unit T=tr_loop_large`, `make unit T=tr_pull_large` |
| Timing step of the large build in the closed-loop model, 30 dB, no offset, 8 seeds | 8 of 8 track, timing step 1,308 clocks median and 1,325 worst, at the reset gains and at the largest gains | `make -C dv/model run CASES=large_reset SEEDS=1-8 ARGS="--syms 128 --quiet"`, the same with `--field TR_KI=2 --field SYN_KI=2 --field SYN_KI_ACQ=1` |
| Timing acquisition with noisy spectra, 9 and 7.3 dB | lock in 1,490 to 1,800 clocks | `make unit T=tr_noise` |
| Coarse-to-fine frequency hand-over, 66 QPSK and 20 16QAM trials up to the coarse range edge | no alias lock | `make unit T=fr_acq` |
| NCO lane phases over 3,000 clocks of random frequency words | bit-exact | `make unit T=fr_nco` |
| Phase search, QPSK at 7.3 dB | no slip in 95,520 symbols, injected slips on X, Y and both corrected | `make unit T=cpr_slip` |
| LLRs and packing, three formats, K = 16 to 256 | bit-exact with the model | `make unit T=dm_pack` |
| Noise estimate after the enable rises behind unanchored pilots, 64QAM at 30 dB and QPSK at 12 dB | within 0.84 and 0.72 dB of the link, no zero LLR in 43,440 | `make unit T=dm_pack` |
| Parts on every decision boundary, and QPSK links at 9 and 8 dB scaled by the MMSE gain | no zero payload LLR, `dm_snr` at 9.20 and 8.00 dB, mean LLR toward the sent bit within 0.5 % of the decoder model | `make unit T=dm_llr` |
| Rate-term rounding of W and V, ties at every shift and saturation | bit-exact with the adaptation chapter over 400 blocks | `make unit T=ea_rate` |
| Line and branch coverage of the unit tests and the default top-level tests | 90 % or more of lines and branches in every unit (lowest: `kb_tr` branches 90.0 %), every uncovered point with a reason | `make coverage` |
| Functional bins of the top-level covergroups | 88 of 96 hit by `make test`, the rest named with the test that would hit them | `make coverage` |
| Blind dispersion scan duration, CD_SETTLE = 8 | 19,795 clocks (small), 102,235 clocks (large) | `make unit T=ctl_scan` |
| Blind dispersion scan against its model, sweep of the range at both signs, seeds 1 to 4 | bit-exact, within 42 and 2 ps/nm without noise, 134 and 13 ps/nm with 20 % tone noise (small, large); C/16 missed by 1 (small) and 2 (large) of 136 noisy scans | `make unit T=ctl_scan SEED=1` to `SEED=4` |
| Back-end model against theory at BER 1e-2 | 0.19 dB (QPSK), 0.19 dB (16QAM), 0.30 dB (64QAM) | `make -C dv/tb model` (`back_check`) |
| Register file, resets, loop-gain refusals, commit and interrupt at the top level | pass | `make -C dv/tb run` (`apb_*`, `reg_*`, `reset_ports`, `reset_dr5`) |
| Proofs of the APB completer, both crossings, the sequencer, the mapped RAM, the NCO, the unwrap and the slip queue bound (bounded at 26 to 37 clocks with the slip buffer shortened to 64 to 256 symbols) | 19 of 19 pass | `make formal` |
| Conditioner AGC and I/Q loops at the reset shifts | output power 1.000, I/Q ratio 0.998 | `make unit T=ic_agc` |
| AGC acquisition gear, X and Y lanes at 0.5, 12, 36 and 128 LSB rms | output power 0.969, 1.004, 0.983 and 0.998 of the settled power where `ic_ready` rises, 262 words after the start | `make unit T=ic_gear` |
| Slip queue with random carrier phase, K = 16 and M = 4 | every output word equals the model, up to 17 entries waiting (bound 23 at the small build) | `make unit T=cpr_slip` |
| Rungs (a) and (b) at 30 dB, DD tracking, with every unit comparison | tracking, every superframe decoded with no bit error and no pilot error | `make -C dv/tb run` (`ladder_a`, `ladder_b`) |
| Rungs (c) to (f): random SOP and DGD, 20 ppm, 2 GHz, skew and I/Q imbalance | tracking in 205,856 to 205,888 symbols, no bit error, every unit comparison passes | `make -C dv/tb corners` (`ladder_c` to `ladder_f`) |
| Cold start on the 14 dB link, then a core reset and a register reset | tracking, no bit error | `make -C dv/tb run` (`reset_core`, `reset_reg`) |
| Injected slips on X, on Y and on both in one clock | counted exactly, corrected from the next pilot | `make -C dv/tb corners` (`mon_slips`) |
| Rung (a) with RDE tracking, and at the largest DD step | tracking, no bit error | `make -C dv/tb run` (`track_rde`, `gain_max`) |
| DP-QPSK at 12 dB, SOP turning at 1 Mrad/s through the singular point, 2,000 ps/nm, 1 T DGD, 0.5 GHz, reset values | design: tracking after 257,344 symbols, BER 8.1e-5 over 8 superframes against a bound of 1.9e-4 (theory 3.4e-5), every lock held. Closed-loop model, seeds 1 to 8 at FINE_KI = 8 over 24 superframes: 8 of 8 hold tracking, BER 7.4e-5 (fixed point) and 7.1e-5 (double precision); 0 of 4 at the former MU_DD = 10 without the rate term | `make -C dv/tb corners` (`sop_singular`), `make -C dv/model run CASES=sop_singular SEEDS=1-8 ARGS="--quiet --frames 24 --field FINE_KI=8"` |
| DP-QPSK at 12 dB, SOP turning at 1 Mrad/s about a random axis, 2,000 ps/nm, 1 T DGD, 0.5 GHz, reset values with no field override, 64 superframes held, seeds 1 to 4 | tracking held with no LOSS cause and no return to CMA, tracking after 235,904 to 283,104 symbols, BER 7.0e-5 to 7.5e-5 against 1.94e-4, no checker assertion (at MU_DD = 10 without the rate term: tracking lost 410 to 2,018 clocks after it was entered at every seed) | `make -C dv/tb run` (`sop_qpsk_reset`), `make -C dv/tb corners` (`sop_qpsk_reset_seeds`) |
| Dispersion sign trial from cold start, reset values, upright front end at 0.5 to 128 LSB rms and 20 dB (+-1,600 to +-2,300 ps/nm) and on the 9 dB acquisition target link, inverted front end at 36 LSB rms from +-1,000 to +-2,500 ps/nm at 20 and 9 dB, and the 14 dB `traffic` link at 1,000 ps/nm through three restarts, a core reset and an underrun | programmed sign kept on every upright link and negative sign taken behind every inverted one: 20 of 20 (`cd_sign`), 60 of 60 (`cd_sign_sweep`), 20 of 20 (`cd_sign_target`), 16 of 16 (`cd_sign_levels`), 4 of 4 (`cd_sign_invert`, `cd_sign_target_invert`), 10 of 10 (`cd_sign_invert_edge`), 15 of 15 acquisitions at seeds 1 to 3 (`cd_sign_restart`), `underrun` at seeds 1 to 3. Under the tone rule 25 of these decisions took the wrong sign (seed 1, main before this change). Unit level: `kb_ctl_seq` on the link's tone and slope model takes no negative sign in 1,000 decisions (42 under the tone rule), and `kb_tr_slope` is bit-exact with its integer reference at both builds | `make -C dv/tb run-list` (tree before the rate-state width change), `make unit T=ctl_sign`, `make unit T=tr_slope`, `make unit T=tr_slope_large` |
| Pilots on lanes other than 0 (K = 16 and 48), and a slip two symbols after the last pilot at K = 32 and 256 | pass | `make -C dv/tb corners` (`ladder_k16`, `ladder_k48`, `slip_last_pilot`, `slip_last_pilot_k256`) |
| CMA then RDE, and CMA then DD with the rate term, at their largest gains | stable, pilot SNR 25.9 and 25.2 dB | `make -C dv/tb corners` (`stab_rde`, `stab_dd_rate`) |
| Equalizer and phase recovery output SNR on the clean 30 dB link, in tracking | 27.1 and 26.6 dB (X), 27.7 and 27.1 dB (Y) | `make -C dv/tb run-list LIST=snr_floor:snr_floor:snr_a` |
| Timing loop delay | 30 clocks at the small build (budget 32), 35 clocks at the large build (budget missed) | `make -C dv/tb run` (`tr_delay`), and `make -C dv/tb run-list SYMS=128 BUILD=$PWD/build/tb/large LIST=tr_delay:tr_delay:traffic` after `make -C dv/tb large` |
| Timing loop at its largest gains, 20 dB, 50 ppm | lock held, mean delay 0.032 sample | `make -C dv/tb run` (`tr_gain_max`) |
| Fine frequency loop delay, and the loop at its largest gains | 16 clocks (budget 20), stable | `make -C dv/tb run` (`fr_loop_delay`, `fr_gain_max`) |
| DD equalizer loop delay, small build | 67 clocks (budget 46, missed) | `make -C dv/tb run` (`dd_loop`) |
| Fixed-point accuracy, Es/N0 at BER 1e-2 of the design less that of the closed-loop model in double precision (equalizer and adaptation), same links, cold start at each of four points, 12 seeds in QPSK, 8 in 16QAM and 16 in 64QAM, 95 % intervals, reset gains (MU_DD = 8, NU = 15) | +0.011 +- 0.028 dB (QPSK), -0.001 +- 0.022 dB (16QAM), -0.006 +- 0.031 dB (64QAM), target 0.2 dB, met in every format. The model in double precision needs 0.39, 0.50 and 1.24 dB more than theory. Before the rate state V was given 4 more fraction bits, the same reset gave +0.320 +- 0.196 dB in 64QAM | `make -C dv/tb awgn` |
| DP-16QAM tracking penalty in the closed-loop model, 1 Mrad/s and 500 kHz, against the static link at the same gains, seeds 1 to 8, 77 clocks | DD at the recommended MU_DD = 8 and NU = 15: 0.36 +- 0.06 dB in fixed point, 0.35 +- 0.06 dB in double precision (target 0.5 dB, met in the model; 0.68 dB against the static link at MU_DD = 10 without the rate term); RDE: no setting holds tracking on both links (missed) | `make -C dv/model run CASES=track_16qam_dd SEEDS=1-8 ARGS="--quiet --skip 16 --frames 24 --sweep 13.9,14.4,14.9,15.4,15.9 --field MU_DD=8 --field NU=15"`, with and without `--static` |
| SOP rotation and phase noise of the channel emulator at 1 Mrad/s and 500 kHz, Jones matrix of every sample against the drawing rule | 1.000000 Mrad/s about the drawn axis, every sample within 7e-16 of the rule and turned by 2.03451e-5 rad from the one before, linewidth 500.0 and 500.9 kHz (seeds 1 and 2) | `make -C dv/tb run` (`sop_rotation`) |
| DP-16QAM tracking penalty on the design, 1 Mrad/s and 500 kHz, against the same link static at the same gains, 12.9 to 15.9 dB, 64 superframes a point after 16 of settling | DD at the recommended MU_DD = 8 and NU = 15: static 14.484 +- 0.016 dB, rotating 14.778 +- 0.017 dB, penalty 0.294 +- 0.023 dB at 95 % (target 0.5 dB, met), every point tracking, no uncorrected slip. RDE (MU = 8, NU = 15): rotating 15.347 +- 0.015 dB, but the static link loses tracking at every point, so no penalty (fails). Seed 1 on the tree before the sign trial change (before the AGC gear: penalty 0.335 +- 0.023 dB) | `make -C dv/tb tracking` (`tracking_16qam_dd`, `tracking_16qam_rde`) |
| Slips at the rotating crossing in DD at the recommended gains, 1 Mrad/s and 500 kHz, counted from the sent symbols | 4,001,792 symbols (977 superframes) at 14.81 dB, BER 9.6e-3: no quarter turn of the decisions against the sent symbols and no uncorrected slip, every lock held, MON_SLIPS 1 for a slip corrected before it reached the output (seed 1, tree before the sign trial change). Six injected steps on the `mon_slips` link: eight turned stretches of 17 and 18 symbols, each ended within the slip buffer and counted by MON_SLIPS_X or MON_SLIPS_Y | `make -C dv/tb tracking` (`slips_16qam`) |
| Timing lock rule on the closed-loop front-end model, 8 seeds each | locks at 7, 9 and 14 dB and at 12,000 ps/nm with 50 ppm, never on noise | `make -C dv/tb model` (`timing_lock`) |
| Structural checks of the large build, one unit at a time within 10 GB | 7 of 10 units pass (`kb_cd`, `kb_ctl`, `kb_eq`, `kb_fr`, `kb_fs`, `kb_ic`, `kb_tr`) and so does the connection run of the top, made by hand. `kb_cpr`, `kb_ea` and `kb_dm` stop at the memory limit (fails) | `make elab-large ELAB_JOBS=1` |
| Large build, cold start in DP-QPSK at 20 dB: 1 T DGD, 1 GHz and 10 ppm without dispersion and at 5,000 ps/nm, rung e (random SOP, 2 T DGD, 5,000 ps/nm, 20 ppm, 2 GHz), and at 30 dB with every field at reset (random SOP, no other impairment) | tracking after 8,444, 8,578, 13,537 and 6,835 clocks (1,080,832, 1,097,984, 1,732,736 and 874,880 symbols), no bit error in 184,512 bits each and no pilot error, every unit comparison of the first three passes, MON_CD 5,000 ps/nm, pilot Es/N0 estimate of rung e 19.54 dB (bound 18.0 dB) | `make -C dv/tb large` (`large_qpsk`, `large_qpsk_cd`, `large_ladder_e`, `large_reset`) |
| Large build, timing loop at its largest gains: every TR_GAIN shift at 2 and every TR_ACQ shift at 1, 20 dB, random SOP, at 12.5 ppm inside the pull-in range and at 50 ppm past it | 12.5 ppm: tracking after 9,115 clocks (1,166,720 symbols), lock held over 16 superframes, no bit error in 984,064 bits, every unit comparison passes. 50 ppm: no timing lock within 2,000,000 symbols (fails) | `make -C dv/tb large` (`large_tr_stable`, `large_tr_gain_max`) |
| Layout of `kb_cordic`, small build, extracted | every net routed, no router DRC or antenna violation, setup and hold +862.9 and +44.2 ps (slow), +1,529.4 and +30.5 ps (fast), routed netlist leaves reset from X with every output known and passes the `cordic` unit test in Icarus | `make pnr PNR_BLOCKS=kb_cordic` |
| Layout of `kb_ram_1r1w` with one 128 x 64 register file macro, extracted | every net routed, no router DRC or antenna violation, setup and hold +1,500.7 and +58.8 ps (slow), +1,548.4 and +65.8 ps (fast), routed netlist passes the `ram` unit test in Icarus | `make pnr PNR_BLOCKS=kb_ram_1r1w:AW=7,DW=64 CORE_UTILIZATION=15` |
| Layout of `kb_cmul` (16 x 16 bits), extracted | every net routed, no router DRC or antenna violation, setup and hold +452.4 and +111.1 ps (slow), +1,208.9 and +58.4 ps (fast), routed netlist leaves reset from X with every output known and passes the `cmul` unit test in Icarus (run by hand) | `make pnr PNR_BLOCKS=kb_cmul` |
| Layout of `kb_ctl`, small build, extracted, crossing paths bounded to one period of the capturing clock, `pclk` at 333 MHz | all 42,664 nets routed, no router DRC or antenna violation, setup and hold +26.7 and +39.7 ps (slow), +647.4 and +14.2 ps (fast), worst setup path from `paddr[2]` to `pslverr`, every crossing bound met by 1,605.9 ps or more, 5,830 um^2 at 44 %, detailed route 59 minutes at a 12.5 GB peak, routed netlist leaves reset from X with all 57 outputs known and passes the `regmap` unit test in Icarus (the `ctl` test reads signals inside the block) | `make pnr PNR_BLOCKS=kb_ctl SYN_CORES=2` under a 13 GB limit |
| Highest `pclk` rate of `kb_ctl`, small build, slow corner | 333 MHz, set by the combinational path from `paddr` through the field range checks to `pslverr`, with 30 % of the period for each port delay. At 500 MHz that path misses by 194.9 ps after synthesis, and at 400 MHz it meets by 5.1 ps before any wire is placed, where placement adds about 110 ps. The fast APB tests run `pclk` at 1,999 ps, above this rate | `make synth SYNTH_UNITS=kb_ctl:SYMS_PER_CLK=32` with `SDC_FILE` set to a copy of the SDC at 2,000 and 2,500 ps |
| Large-build synthesis, slow corner, before placement, bottom up through timing models | 52 of 82 entries finished with every slack met, `kb_ic_pol` and `kb_tr_slope_bank` negative, the rest stopped at the time limit or in synthesis, so `kb_rx` has no figure (fails) | `make synth SYN_JOBS=5` |
| Cold-start acquisition at 9 dB, reset values | tracking after 235,872 symbols, BER 4.1e-3 against a bound of 6.0e-3, MON_SNR 8.17 dB, LLR scale 1.5 % above the decoder model (at MU_DD = 10 without the rate term: 218,720 symbols, BER 3.2e-3, MON_SNR 8.77 dB) | `make -C dv/tb run` (`acq_qpsk`) |
| Acquisition target, 20 trials not used for tuning, reset values (reciprocal table, TR_ACQ gains, AGC gear, MU_DD = 8 and NU = 15) | 20 of 20 acquire, worst 364,576 and median 278,784 symbols, BER 2.7e-3 to 4.5e-3 against 6.0e-3, dispersion step ending 1,616 clocks after ENABLE, timing step 1,743 to 5,496 clocks against its budget of 7,488. The first 16 trials repeat the earlier run of 16 (worst 338,848, median 280,928). Before the AGC gear and the EQ reset change: worst 356,000 and median 268,064 symbols over 20 | `make -C dv/tb run-list LIST=acq_target:acq_target:acq_target EXTRA=+trials=20` |
| Acquisition at 7.33 dB (theory BER 1e-2), K = 16 and 256, 20 trials each, reset values | K = 16: 20 of 20, worst 308,832 and median 274,496 symbols, BER 1.20e-2 to 1.55e-2 against 1.91e-2. K = 256: 20 of 20, worst 321,696 and median 287,392 symbols, BER 1.18e-2 to 1.43e-2 against 1.91e-2. Before the AGC gear and the EQ reset change trial 6 of K = 256 locked the frequency loop on an alias about 97 MHz from the offset and did not acquire | `make -C dv/tb run-list LIST="acq_k16:acq_trials:acq_k16 acq_k256:acq_trials:acq_k256" EXTRA=+trials=20` |
| Closed-loop model against the design, rungs (a) to (f), `acq_qpsk`, `ladder_g` | step lengths within 152 clocks, tracking within 5,248 symbols, no bit error on (a) to (f), BER 0.9e-3 and 1.2e-3 lower than the design at 9 dB | `make -C dv/model run`, `make -C dv/tb run-list` |
| Acquisition target in the closed-loop model, 64 trials not used for tuning, before the reciprocal table and TR_ACQ gains | 64 pass with MU = 7 and SYN_KI = 2 (worst 447,296 symbols), 16 at MU = 10 and SYN_KI = 3 | `make -C dv/model run CASES=acq_target SEEDS="1 201-203"` |
| Acquisition step lengths in the closed-loop model, 256 tuning trials, reset values before the reciprocal table and TR_ACQ gains, 95th percentile | dispersion 1,341, timing 7,449, CMA 4,096, frame 256, frequency 324, phase 16, switch 256 clocks, giving step budgets that sum to 13,952 of the 15,625 clocks at SF_WORDS = 128 | `make -C dv/model run CASES=acq_target_mu7 SEEDS=301-316` |
| Acquisition target in the closed-loop model, 640 trials not used for tuning, and 320 at SF_WORDS = 256, before the reciprocal table and TR_ACQ gains | 635 of 640 pass, median 344,896 and worst passing 484,160 symbols, and 317 of 320 at SF_WORDS = 256 (median 353,088, worst passing 492,352), every failure in the timing step (missed) | `make -C dv/model run CASES=acq_target_mu7 SEEDS=401-420` and `SEEDS=421-440`, `make -C dv/model run CASES=acq_target_sf256 SEEDS=401-420` |
| Acquisition target on the design with MU = 7 and SYN_KI = 2 from the case file, 16 seeds, before the reciprocal table and TR_ACQ gains | 16 of 16 acquire, worst 424,640 and median 360,288 symbols, BER 3.1e-3 to 4.1e-3 against 6.0e-3 | `make -C dv/tb run-list LIST=acq_target_mu7:acq_target:acq_target_mu7` |
| Resets of each domain during acquisition and in tracking, CTRL.RESTART, a format change by commit | re-acquisition and no bit error in every run. `reset_reg_acq`, which failed under the tone rule of the sign trial, passes with the slope rule | `make -C dv/tb corners` (`reset_*_acq`, `reset_*_track`, `restart`, `format_change`) |
| Swapped, inverted and swapped-and-inverted polarizations, 12 dB, and a pilot across the block boundary | tracking, BER within bound | `make -C dv/tb corners` (`swap_xy`, `invert_y`, `invert_both`, `invert_nocd`, `swap_invert`, `pilot_straddle`) |
| DP-16QAM rungs (a) and (c) at MU = MU_DD = 8 | tracking, every unit comparison passes | `make -C dv/tb corners` (`ladder_a_16qam`, `ladder_c_16qam`) |
| DP-64QAM rungs (a) and (c) at 30 dB with the recommended 64QAM settings (MU = MU_DD = 8, ANGLES = 32, SWITCH_SETTLE = 32) | tracking after 261,632 and 295,936 symbols, no bit error in 184,512 bits each, pilot Es/N0 28.0 and 27.6 dB, every unit comparison passes | `make -C dv/tb run-list` (`ladder_a_64qam`, `ladder_c_64qam` of the corner list) |
| Rung (a) with DD tracking and the rate term at the largest gains the register rules allow (MU = 7, MU_DD = 7, NU = 17) | tracking, no bit error, every unit comparison passes | `make -C dv/tb run` (`rate_max`) |

The large-build timing loop sums to 35 clocks from the unit latencies, and
the DD loop at the large build is not measured.

### Monitors and the blind scan

Each monitor is read through its register at the top level and compared with
the channel emulator. The figures are for the points where the chain holds
tracking. The sweeps that contain points where it does not are listed in
`doc/known_issues.rst`. All are measured by `make -C dv/tb corners`.

| Monitor | Accuracy required | Measured | Test |
|---|---|---|---|
| MON_FO | 10 MHz | at most 0.63 MHz from -2.5 to +2.5 GHz (0.18 MHz at -2.5 GHz, 0.58 MHz at +2.5 GHz), 0.22 MHz at +1.25 GHz behind an inverted front end | `mon_fo`, `mon_fo_invert` |
| MON_SNR | 1 dB | 0.33, 0.37, 0.52, 0.64 and 0.74 dB below the link at 8, 11, 14, 17 and 20 dB | `mon_snr` |
| MON_PILOT_ERR / MON_PILOT_CNT | binomial bound of the true pilot error rate | 8.40e-3 against a payload ratio of 7.89e-3 at 8 dB, and 8.76e-3 against 7.64e-3 after CTRL.MON_CLEAR | `mon_ber` |
| MON_DGD | T/8 | 0.008 T at 0, 1.000 T at 1 T and 1.984 T at 2 T (span 16, 15 dB); a quarter of spans 8, 16 and 32 at 0.996, 1.996 and 3.977 T (spans 8 and 32 by `make -C dv/tb run` before the AGC gear); every point from 0 to a quarter of the three spans within 0.078 T | `mon_dgd`, `span_8`, `span_16`, `span_32` |
| MON_SLIPS | exact | exact for slips on X, on Y and on both in one clock | `mon_slips` |
| MON_CD, programmed | exact, with the sign | exact at -12,000 ps/nm, and +5,000 with CD_NEG behind an inverted front end | `mon_cd`, `mon_cd_invert` |
| MON_CD, blind scan | 128 ps/nm (C/16) | At one ADC sampling phase: 0 to 98 ps/nm at both range ends, 0, 4,400 and 7,300 ps/nm at both signs and behind both front ends at seeds 1 and 2, except 143 ps/nm at -12,000 (seed 1) and 174 ps/nm at 12,000 (seed 2), both missed; ten values drawn within +-9,000 ps/nm: RMS 85 ps/nm, 170 ps/nm at -6,590 (missed). With dispersion within +-12,000 ps/nm, front end and sampling phase drawn, 80 draws: RMS 164 ps/nm, largest 497 ps/nm, 29 beyond C/16 (missed), all within the 600 ps/nm that the interface chapter states. One bit error in one draw, none at the other points | `cd_scan`, `cd_scan_invert`, `cd_scan_acc`, `mon_cd_scan` |
| MON_SYNTH, mean of 64 reads | 1 ppm | within 0.03 ppm at -50, -20, 0, +20 and +50 ppm, and the mean of the `synth_word` updates taken in tracking within 0.16 ppm | `mon_synth` |

The acquisition target is met on the 20 trials of `acq_target` and on the
20 trials each of `acq_k16` and `acq_k256` at 7.33 dB. Before the AGC gear
one trial of `acq_k256` locked the frequency loop on an alias and did not
acquire.
The fixed-point accuracy target is met in all three formats. The tracking
target is met on the design in DD tracking at the recommended gains, and
RDE tracking of DP-16QAM does not hold the static link. See
`doc/known_issues.rst`.
