import numpy as np

TAG_PAYLOAD, TAG_PILOT, TAG_TRAIN = 0, 1, 2
FMT_QPSK, FMT_QAM16, FMT_QAM64 = 0, 1, 2
BITS = {FMT_QPSK: 1, FMT_QAM16: 2, FMT_QAM64: 3}
LEVELS = {FMT_QPSK: 2, FMT_QAM16: 4, FMT_QAM64: 8}
KINV = {FMT_QPSK: 1448, FMT_QAM16: 3238, FMT_QAM64: 6636}
A2 = {FMT_QPSK: 32768, FMT_QAM16: 6554, FMT_QAM64: 1560}
GRAY = {
    FMT_QPSK: {0: 1, 1: -1},
    FMT_QAM16: {0b00: 3, 0b01: 1, 0b11: -1, 0b10: -3},
    FMT_QAM64: {0b000: 7, 0b001: 5, 0b011: 3, 0b010: 1, 0b110: -1, 0b111: -3, 0b101: -5, 0b100: -7},
}
ACC_RESET = 4194304
SMOOTH = 8

# metrics that round to zero: exactly zero (a part on a boundary), and the rest
ZERO_METRICS = [0, 0]


def recip(m):
    return int(np.floor(2.0 ** 21 / (65 + 2 * m) + 0.5))


def coefficients(fmt):
    """(slope, offset) per region and bit, from the Gray map and the max-log metric."""
    levels = LEVELS[fmt]
    m = BITS[fmt]
    label = {v: k for k, v in GRAY[fmt].items()}
    table = {}
    for region in range(levels):
        lev = 2 * region - levels + 1
        for b in range(m):
            bit = (label[lev] >> (m - 1 - b)) & 1
            other = [v for v, k in label.items() if ((k >> (m - 1 - b)) & 1) != bit]
            near = min(other, key=lambda v: (abs(v - lev), v))
            l0, l1 = (lev, near) if bit == 0 else (near, lev)
            table[(region, b)] = ((l0 - l1) // 2, (l1 * l1 - l0 * l0) // 8)
    return table


COEF = {f: coefficients(f) for f in (FMT_QPSK, FMT_QAM16, FMT_QAM64)}


def round_sat(x, shift, width):
    v = (int(x) + (1 << (shift - 1))) >> shift if shift else int(x)
    return max(-(1 << (width - 1)), min((1 << (width - 1)) - 1, v))


def gain_of(noise, fmt):
    n = max(noise, 1)
    e = n.bit_length() - 1
    norm = (n << (15 - e)) & 0xFFFF
    mant = (norm >> 10) & 0x1F
    prod = A2[fmt] * recip(mant)
    half = prod >> (6 + e)
    return min((half + 1) >> 1, 65535)


def unbiased_noise(power):
    """P / (1 - P) as P (1 + P) (1 + P^2) (1 + P^4), rounded after each product."""
    half = 1 << 15
    total = (power * (65536 + power) + half) >> 16
    square = (power * power + half) >> 16
    product = (total * (65536 + square) + half) >> 16
    fourth = (square * square + half) >> 16
    return min((product * (65536 + fourth) + half) >> 16, 65535)


def level_scale_of(noise, fmt):
    return KINV[fmt] + ((KINV[fmt] * noise + (1 << 15)) >> 16)


def symbol_llrs(re, im, fmt, gain, scale=None):
    """LLRs of one polarization's symbol, I bits then Q bits."""
    out = []
    levels = LEVELS[fmt]
    scale = KINV[fmt] if scale is None else scale
    for y in (re, im):
        t = round_sat(y * scale, 11, 14)
        region = min(max((t + levels * 256) >> 9, 0), levels - 1)
        u = t * gain
        for b in range(BITS[fmt]):
            slope, offset = COEF[fmt][(region, b)]
            metric = slope * u + offset * (gain << 9)
            llr = round_sat(metric, 12, 8)
            if llr == 0:
                ZERO_METRICS[metric != 0] += 1
                llr = 1 if metric > 0 or (metric == 0 and slope > 0) else -1
            out.append(llr)
    return out


class Stream:
    """Per-clock inputs: valid, sof, fmt, x/y (lanes complex ints), tag, ref_x, ref_y, en."""

    def __init__(self, lanes):
        self.lanes = lanes
        self.rows = []

    def add(self, **row):
        self.rows.append(row)


def simulate(stream):
    lanes = stream.lanes
    rows = stream.rows
    clocks = len(rows) + 20
    groups = lanes // 16

    # pilot statistics, per input entry c
    e2_sum = np.zeros(clocks + 8, dtype=np.int64)
    e2_cnt = np.zeros(clocks + 8, dtype=np.int64)
    rise = np.zeros(clocks + 8, dtype=bool)
    bits = []
    errs = []
    for c, r in enumerate(rows):
        s_sum = 0
        s_cnt = 0
        nb = 0
        ne = 0
        if r["valid"]:
            for g in range(groups):
                for i in range(16 * g, 16 * g + 16):
                    if r["tag"][i] == TAG_PILOT:
                        for sym, ref in ((r["x"][i], r["ref_x"][i]), (r["y"][i], r["ref_y"][i])):
                            pr = -362 if ref & 1 else 362
                            pi = -362 if ref & 2 else 362
                            sq = (int(sym.real) - pr) ** 2 + (int(sym.imag) - pi) ** 2
                            s_sum += min((sq + 2) >> 2, 65535)
                            s_cnt += 1
                        break
            for i in range(lanes):
                if r["en"] and r["tag"][i] == TAG_PILOT:
                    nb += 4
                    for sym, ref in ((r["x"][i], r["ref_x"][i]), (r["y"][i], r["ref_y"][i])):
                        ne += int((sym.real < 0) != bool(ref & 1)) + int((sym.imag < 0) != bool(ref & 2))
        e2_sum[c + 6] = s_sum
        e2_cnt[c + 6] = s_cnt
        rise[c + 6] = bool(r["en"]) and not (c > 0 and rows[c - 1]["en"])
        bits.append(nb)
        errs.append(ne)

    # smoothing, clock t: the sum register holds entry t-6; the estimate
    # restarts at the first update with pilots from the rise of the enable on,
    # and the shift follows the pilots seen since, up to SMOOTH
    acc = ACC_RESET
    power = np.zeros(clocks + 8, dtype=np.int64)
    pair_s = pair_c = 0
    pair_r = False
    waiting = False
    seen = 1 << SMOOTH
    u1 = None
    for t in range(clocks + 8):
        power[t] = acc >> 8
        if t % 2 == 0:
            if u1 is not None and t >= 2:
                s, prod, shift, restart = u1
                delta = ((s << 8) - prod) >> shift
                acc = max((0 if restart else acc) + delta, 0)
            pair_s, pair_c, pair_r = e2_sum[t], e2_cnt[t], rise[t]
        else:
            cnt = int(pair_c + e2_cnt[t])
            restart = waiting or pair_r or rise[t]
            seen_next = min((0 if restart else seen) + cnt, 1 << SMOOTH)
            shift = SMOOTH if seen_next == 0 else (seen_next - 1).bit_length()
            u1 = (int(pair_s + e2_sum[t]), 0 if restart else cnt * acc, shift, restart and cnt > 0)
            waiting = restart and cnt == 0
            if cnt:
                seen = seen_next

    # dm_snr is the unbiased noise of the power six clocks before
    noise = np.array([unbiased_noise(int(power[max(t - 6, 0)])) for t in range(clocks + 8)], dtype=np.int64)

    # soft bits per entry, gain and level scale of clock c+2 and c+1 from the noise of clock c-1
    packed = []
    origin = []
    armed = False
    first = False
    hold = []
    for c, r in enumerate(rows):
        if not r["valid"]:
            continue
        fmt = r["fmt"]
        snr = int(noise[c - 1]) if c >= 1 else unbiased_noise(ACC_RESET >> 8)
        g = gain_of(snr, fmt)
        k = level_scale_of(snr, fmt)
        en = rows[c + 6]["en"] if c + 6 < len(rows) else rows[-1]["en"]
        llrs = []
        if r["sof"]:
            pass
        for i in range(lanes):
            if r["tag"][i] == TAG_PAYLOAD:
                llrs += symbol_llrs(int(r["x"][i].real), int(r["x"][i].imag), fmt, g, k)
                llrs += symbol_llrs(int(r["y"][i].real), int(r["y"][i].imag), fmt, g, k)
        if not en:
            armed = False
            hold = []
            continue
        if r["sof"]:
            if armed and hold:
                packed.append((first, hold + [0] * (12 * lanes - len(hold))))
                origin.append((rows[c - 1]["frame"], len(hold)))
                first = False
            armed = True
            first = True
            hold = []
            continue
        if armed:
            hold = hold + llrs
            if len(hold) >= 12 * lanes:
                packed.append((first, hold[: 12 * lanes]))
                origin.append((r["frame"], 12 * lanes))
                first = False
                hold = hold[12 * lanes:]
    return dict(words=packed, origin=origin, noise=noise, power=power, bits=bits, errs=errs)
