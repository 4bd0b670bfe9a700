import numpy as np

from cpr_model import TAG_PAYLOAD, TAG_PILOT, TAG_TRAIN, FMT_QPSK, FMT_QAM16, FMT_QAM64

LEVELS = {FMT_QPSK: 2, FMT_QAM16: 4, FMT_QAM64: 8}
NORM = {FMT_QPSK: np.sqrt(2.0), FMT_QAM16: np.sqrt(10.0), FMT_QAM64: np.sqrt(42.0)}


def framing(words, lanes, sf_words, train_words, pilot_k, first=1):
    """Tags and sof for words; word indices below first are priming payload words."""
    tag = np.full((words, lanes), TAG_PAYLOAD, dtype=np.int64)
    sof = np.zeros(words, dtype=np.int64)
    for w in range(first, words):
        pos = (w - first) % sf_words
        if pos == 0:
            sof[w] = 1
        if pos < train_words:
            tag[w, :] = TAG_TRAIN
        else:
            p = (pos - train_words) * lanes + np.arange(lanes)
            tag[w, p % pilot_k == 0] = TAG_PILOT
    return tag, sof


def symbols(rng, fmt, tag):
    shape = tag.shape
    levels = LEVELS[fmt]
    li = rng.integers(0, levels, shape)
    lq = rng.integers(0, levels, shape)
    payload = ((2 * li - levels + 1) + 1j * (2 * lq - levels + 1)) / NORM[fmt]
    ref = rng.integers(0, 4, shape)
    known = (1 - 2 * (ref & 1)) + 1j * (1 - 2 * ((ref >> 1) & 1))
    known = known / np.sqrt(2.0)
    is_known = tag != TAG_PAYLOAD
    tx = np.where(is_known, known, payload)
    return tx, np.where(is_known, ref, 0)


def channel(rng, tx, esn0_db, ramp, linewidth_step, start_phase):
    n = tx.size
    steps = rng.normal(0.0, linewidth_step, n) if linewidth_step > 0 else np.zeros(n)
    theta = start_phase + ramp * np.arange(n) + np.cumsum(steps)
    sigma = np.sqrt(10 ** (-esn0_db / 10) / 2)
    noise = sigma * (rng.normal(size=n) + 1j * rng.normal(size=n))
    rx = tx.reshape(-1) * np.exp(1j * theta) + noise
    return rx.reshape(tx.shape), theta.reshape(tx.shape)


def quantize(v):
    re = np.clip(np.round(v.real * 512), -2048, 2047).astype(np.int64)
    im = np.clip(np.round(v.imag * 512), -2048, 2047).astype(np.int64)
    return re, im


def pack(values, width):
    """Rows of lane values to hex lines, lane 0 in the low bits."""
    lines = []
    mask = (1 << width) - 1
    for row in values:
        acc = 0
        for i, v in enumerate(row):
            acc |= (int(v) & mask) << (width * i)
        lines.append(format(acc, "x"))
    return lines


def pack_complex(re, im, width):
    lanes = re.shape[1]
    inter = np.zeros((re.shape[0], 2 * lanes), dtype=np.int64)
    inter[:, 0::2] = re
    inter[:, 1::2] = im
    return pack(inter, width)
