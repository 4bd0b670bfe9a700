import math

import numpy as np

TAG_PAYLOAD, TAG_PILOT, TAG_TRAIN = 0, 1, 2
FMT_QPSK, FMT_QAM16, FMT_QAM64 = 0, 1, 2
SYM_W = 12
ROT_W = 10
BPS_C_FRAC = 7
OUT_C_FRAC = 10
QUARTER_PI = 0.7853981633974483


def round_shift(x, shift):
    x = np.asarray(x, dtype=np.int64)
    if shift == 0:
        return x
    return (x + (1 << (shift - 1))) >> shift


def saturate(x, width):
    return np.clip(x, -(1 << (width - 1)), (1 << (width - 1)) - 1)


def round_sat(x, shift, width):
    return saturate(round_shift(x, shift), width)


def round_real(v):
    return int(math.floor(v + 0.5))


def slot_n(h, b):
    odd = b % 2
    if h == 0:
        return -b
    if h < 16:
        return -(2 * (16 - h) - odd)
    if h == 16:
        return 0
    return 2 * (h - 16) - odd


def tables(b):
    bps_cos = np.zeros(16, dtype=np.int64)
    bps_sin = np.zeros(16, dtype=np.int64)
    for p in range(1, 16):
        m = slot_n(16 + p, b)
        bps_cos[p] = round_real(math.cos(QUARTER_PI * m / b) * 2.0 ** BPS_C_FRAC)
        bps_sin[p] = round_real(math.sin(QUARTER_PI * m / b) * 2.0 ** BPS_C_FRAC)
    out_cos = np.zeros(32, dtype=np.int64)
    out_sin = np.zeros(32, dtype=np.int64)
    phase = np.zeros(32, dtype=np.int64)
    n_of = np.zeros(32, dtype=np.int64)
    for h in range(32):
        n = slot_n(h, b)
        n_of[h] = n
        out_cos[h] = round_real(math.cos(QUARTER_PI * n / b) * 2.0 ** OUT_C_FRAC)
        out_sin[h] = round_real(math.sin(QUARTER_PI * n / b) * 2.0 ** OUT_C_FRAC)
        phase[h] = round_real(8192.0 * n / b) & 0xFFFF
    active = np.zeros(32, dtype=bool)
    pairs = (b - 1) >> 1
    active[0] = True
    active[16] = b % 2 == 0
    for p in range(1, 16):
        active[16 + p] = active[16 - p] = p <= pairs
    return bps_cos, bps_sin, out_cos, out_sin, phase, n_of, active


def distance(v, known, fmt):
    """fmt is one format or one per row of v."""
    mag = np.abs(v)
    level64 = np.where(mag <= 20, 10, np.where(mag <= 39, 30, np.where(mag <= 59, 49, 69)))
    level = np.where(fmt == FMT_QPSK, 45, np.where(fmt == FMT_QAM16, np.where(mag <= 40, 20, 61), level64))
    level = np.where(known, 45, level)
    return np.minimum(np.abs(mag - level), 31)


def scores(x, known, fmt, b):
    """x: complex integer symbols (re, im arrays), shape (n,). Returns (n, 32)."""
    bps_cos, bps_sin, *_ = tables(b)
    a = round_shift(x[0], SYM_W - ROT_W + 1)
    bb = round_shift(x[1], SYM_W - ROT_W + 1)
    n = a.size
    cand_re = np.zeros((n, 32), dtype=np.int64)
    cand_im = np.zeros((n, 32), dtype=np.int64)
    cand_re[:, 0] = (a - bb) * 91
    cand_im[:, 0] = (a + bb) * 91
    cand_re[:, 16] = a << BPS_C_FRAC
    cand_im[:, 16] = bb << BPS_C_FRAC
    for p in range(1, 16):
        c, s = bps_cos[p], bps_sin[p]
        cand_re[:, 16 + p] = a * c + bb * s
        cand_im[:, 16 + p] = bb * c - a * s
        cand_re[:, 16 - p] = a * c - bb * s
        cand_im[:, 16 - p] = bb * c + a * s
    cand_re = round_shift(cand_re, BPS_C_FRAC)
    cand_im = round_shift(cand_im, BPS_C_FRAC)
    k = known[:, None]
    dre = distance(cand_re, k, fmt)
    dim = distance(cand_im, k, fmt)
    return dre * dre + dim * dim


def quad(re, im):
    if re >= 0 and abs(re) >= abs(im):
        return 0
    if im > 0 and abs(im) >= abs(re):
        return 1
    if im < 0 and abs(im) >= abs(re):
        return 3
    return 2


def turn_back(re, im, q):
    def neg(v):
        return np.where(v == -2048, 2047, -v)

    re = np.asarray(re)
    im = np.asarray(im)
    q = np.asarray(q) % 4
    out_re = np.select([q == 0, q == 1, q == 2, q == 3], [re, im, neg(re), neg(im)])
    out_im = np.select([q == 0, q == 1, q == 2, q == 3], [im, neg(re), neg(im), re])
    return out_re, out_im


class Config:
    def __init__(self, lanes=32, fmt=FMT_QPSK, angles=16, win=16, slip_m=4):
        self.lanes = lanes
        self.fmt = fmt
        self.angles = angles
        self.win = win
        self.slip_m = slip_m


def run(cfg, x_re, x_im, y_re, y_im, tag, ref_x, ref_y, enable_words=None):
    """Inputs are (words, lanes) integer arrays, word 0 being the priming word.

    Returns a dict with per-polarization winners, quadrants, rotated symbols,
    anchor events and corrected outputs for words 0 .. words-2."""
    words, lanes = x_re.shape
    b = cfg.angles
    _, _, out_cos, out_sin, phase, n_of, active = tables(b)
    win = min(max(cfg.win, 4), 32)
    left = win >> 1
    right = win - left - 1
    known = (tag == TAG_PILOT) | ((tag == TAG_TRAIN) & ((np.arange(lanes) % 16) == 0)[None, :])
    flat_known = known.reshape(-1)
    result = {}
    for pol, (re, im, refs) in enumerate(((x_re, x_im, ref_x), (y_re, y_im, ref_y))):
        # a format per word follows the epoch of the data
        fmt = cfg.fmt if np.isscalar(cfg.fmt) else np.repeat(np.asarray(cfg.fmt), lanes)[:, None]
        sc = scores((re.reshape(-1), im.reshape(-1)), tag.reshape(-1) != TAG_PAYLOAD, fmt, b)
        cum = np.cumsum(sc, axis=0) & 0xFFFF
        total = sc.shape[0]
        idx = np.arange(total)
        r_idx = np.minimum(idx + right, total - 1)
        l_idx = idx - left - 1
        c_right = cum[r_idx]
        c_left = np.where(l_idx[:, None] >= 0, cum[np.maximum(l_idx, 0)], 0)
        window = (c_right - c_left) & 0xFFFF
        window = np.where(active[None, :], window, 0xFFFF)
        slot = np.argmin(window, axis=1)
        n = n_of[slot]

        # unwrap; the first word only primes the carry
        q = np.zeros(total, dtype=np.int64)
        jump = np.zeros(total, dtype=np.int64)
        d = np.diff(n, prepend=n[0])
        jump = np.where(d >= b, -1, np.where(d < -b, 1, 0))
        jump[:lanes] = 0
        q = np.cumsum(jump) % 4

        coef_re = out_cos[slot]
        coef_im = -out_sin[slot]
        xr = re.reshape(-1)
        xi = im.reshape(-1)
        rot_re = round_sat(xr * coef_re - xi * coef_im, OUT_C_FRAC, SYM_W)
        rot_im = round_sat(xr * coef_im + xi * coef_re, OUT_C_FRAC, SYM_W)
        zu_re, zu_im = turn_back(rot_re, rot_im, q)

        # anchoring, clocked as in the design: insert, sum, decide
        groups = lanes // 16
        state_a = 0
        count = 0
        hist = []
        m4 = None
        anchored = False
        events = []
        slips = 0
        last_up = None
        last_down = None
        ups = jump == 1
        downs = jump == -1
        entries_by_word = []
        for w in range(words):
            ent = []
            for g in range(groups):
                lanes_g = [w * lanes + 16 * g + i for i in range(16)]
                kl = [p for p in lanes_g if flat_known[p]]
                # step tracking resets at every known symbol
                first = kl[0] if kl else None
                for p in lanes_g:
                    if w > 0 and ups[p]:
                        last_up = p
                    if w > 0 and downs[p]:
                        last_down = p
                    if p == first:
                        ent.append((p, last_up, last_down))
                        last_up = None
                        last_down = None
            entries_by_word.append(ent)
        for w in range(words):
            event = False
            k = 0
            if m4 is not None and m4[0]:
                anchored_before = anchored
                anchored = True
                k = quad(m4[1], m4[2])
                if k != 0:
                    event = True
                    events.append((m4[3][k], k))
                    if anchored_before:
                        slips += 1
            m = cfg.slip_m
            if count >= m and not event:
                sre = sum(e[0] for e in hist[:m])
                sim = sum(e[1] for e in hist[:m])
                starts = {}
                for qq in (1, 2, 3):
                    st = hist[0][3]
                    for e in hist[:m]:
                        if e[2] == qq:
                            if qq == 1 and e[5] is not None:
                                st = e[5]
                            elif qq == 3 and e[4] is not None:
                                st = e[4]
                            else:
                                st = e[3]
                    starts[qq] = st
                m4 = (True, sre, sim, starts)
            else:
                m4 = (False, 0, 0, None)
            new = []
            for p, up, down in entries_by_word[w]:
                zr, zi = int(zu_re[p]), int(zu_im[p])
                rb = int(refs.reshape(-1)[p])
                c = -1 if rb & 1 else 1
                dd = -1 if rb & 2 else 1
                wr, wi = c * zr + dd * zi, c * zi - dd * zr
                wr, wi = [(wr, wi), (wi, -wr), (-wr, -wi), (-wi, wr)][state_a]
                new.append((wr, wi, quad(wr, wi), p & 0xFFFF,
                            None if up is None else up & 0xFFFF,
                            None if down is None else down & 0xFFFF))
            hist = (new[::-1] + hist)[:9]
            count = 0 if event else min(count + len(new), 9)
            if event:
                state_a = (state_a + k) % 4
        # output correction, one queue entry per word
        applied = np.zeros(total, dtype=np.int64)
        delta = np.zeros(total + 1, dtype=np.int64)
        prev_word = -1
        for start, k in events:
            sw = start // lanes
            word = max(sw, prev_word + 1)
            pos = start if word == sw else word * lanes
            delta[pos] += k
            prev_word = word
        applied = np.cumsum(delta[:total]) % 4
        out_re, out_im = turn_back(zu_re, zu_im, applied)
        result[pol] = dict(slot=slot.reshape(words, lanes), q=q.reshape(words, lanes),
                           out_re=out_re.reshape(words, lanes), out_im=out_im.reshape(words, lanes),
                           rot_re=rot_re.reshape(words, lanes), rot_im=rot_im.reshape(words, lanes),
                           phase=phase[slot].reshape(words, lanes), events=events, slips=slips,
                           known=known)
    return result
