import numpy as np

from dm_model import FMT_QAM16, FMT_QAM64, FMT_QPSK, LEVELS, TAG_PAYLOAD, TAG_PILOT, TAG_TRAIN

NORM = {FMT_QPSK: np.sqrt(2.0), FMT_QAM16: np.sqrt(10.0), FMT_QAM64: np.sqrt(42.0)}
HEX_FILES = ("x", "y", "tag", "refx", "refy", "ctl")


def pack(values, width):
    mask = (1 << width) - 1
    acc = 0
    for i, v in enumerate(values):
        acc |= (int(v) & mask) << (width * i)
    return format(acc, "x")


def word_tags(w, lanes, train_words, pilot_k):
    tag = np.full(lanes, TAG_PAYLOAD)
    if w < train_words:
        tag[:] = TAG_TRAIN
    else:
        p = (w - train_words) * lanes + np.arange(lanes)
        tag[p % pilot_k == 0] = TAG_PILOT
    return tag


def draw_parts(rng, fmt, lanes):
    """Random payload symbols, pilot references and the pilots they give, at unit power."""
    lv = LEVELS[fmt]
    li = rng.integers(0, lv, lanes)
    lq = rng.integers(0, lv, lanes)
    data = ((2 * li - lv + 1) + 1j * (2 * lq - lv + 1)) / NORM[fmt]
    ref = rng.integers(0, 4, lanes)
    known = ((1 - 2 * (ref & 1)) + 1j * (1 - 2 * (ref >> 1 & 1))) / np.sqrt(2)
    return data, known, ref


def quantize(v):
    return np.clip(np.round(v.real * 512), -2048, 2047) + 1j * np.clip(np.round(v.imag * 512), -2048, 2047)


def add_word(lines, syms, tag, refs):
    lanes = len(tag)
    inter = lambda c: [int(c[i // 2].real) if i % 2 == 0 else int(c[i // 2].imag) for i in range(2 * lanes)]
    lines["x"].append(pack(inter(syms[0]), 12))
    lines["y"].append(pack(inter(syms[1]), 12))
    lines["tag"].append(pack(tag, 2))
    lines["refx"].append(pack(refs[0], 2))
    lines["refy"].append(pack(refs[1], 2))


def write_vectors(out, lines, ctl, result, clock, format_lead):
    # the register side switches cfg_format well ahead of the word that
    # carries the new epoch, so words in flight must keep the format of theirs
    for c, (bits, fmt) in enumerate(ctl):
        shown = ctl[min(c + format_lead, len(ctl) - 1)][1]
        lines["ctl"].append(format(bits | shown << 3, "x"))
    for k, v in lines.items():
        (out / f"{k}.hex").write_text("\n".join(v) + "\n")
    words = result["words"]
    (out / "expword.hex").write_text("\n".join(pack(w, 8) for _, w in words) + "\n")
    (out / "expsof.hex").write_text("\n".join(str(int(f)) for f, _ in words) + "\n")
    (out / "cfg.txt").write_text(f"{clock} {len(words)}\n")


def check_monitor(mon, model):
    """Pilot counts five clocks after their word and the noise estimate clock by clock; returns the errors."""
    errors = 0
    n = len(model["bits"])
    if not np.array_equal(mon[5:n + 5, 1], model["bits"]) or not np.array_equal(mon[5:n + 5, 2], model["errs"]):
        print("pilot counts differ")
        errors += 1
    noise = model["noise"][: len(mon)]
    if not np.array_equal(mon[:, 0], noise):
        bad = np.nonzero(mon[:, 0] != noise)[0]
        print(f"dm_snr differs from clock {bad[0]}: {mon[bad[0], 0]} against {noise[bad[0]]}")
        errors += 1
    return errors
