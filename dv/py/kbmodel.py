import numpy as np
from scipy.signal import fftconvolve
from scipy.special import erfc

LAMBDA = 1550e-9
LIGHT = 299792458.0
SPS = 4

# gray levels per dimension, indexed by the bits read as a binary number
LEVELS = {
    1: np.array([1, -1]),
    2: np.array([3, 1, -3, -1]),
    3: np.array([7, 5, 1, 3, -7, -5, -1, -3]),
}
NORM = {1: 1 / np.sqrt(2), 2: 1 / np.sqrt(10), 3: 1 / np.sqrt(42)}


class Frame:
    def __init__(self, syms=32, sf_words=64, train_words=4, pilot_k=32, format=0, **_):
        self.syms = syms
        self.sf_words = sf_words
        self.train_words = train_words
        self.pilot_k = pilot_k
        self.format = format

    @property
    def bpd(self):
        return self.format + 1

    @property
    def length(self):
        return self.sf_words * self.syms

    @property
    def train(self):
        return self.train_words * self.syms

    def tags(self):
        """0 payload, 1 pilot, 2 training, per symbol of a superframe."""
        pos = np.arange(self.length) - self.train
        tags = np.where(pos % self.pilot_k == 0, 1, 0)
        tags[pos < 0] = 2
        return tags

    @property
    def pilots(self):
        return int(np.sum(self.tags() == 1))

    @property
    def data_symbols(self):
        return int(np.sum(self.tags() == 0))

    @property
    def data_bits(self):
        return self.data_symbols * 4 * self.bpd


def lfsr_bits(pol, count):
    state = [1] * 15
    tap = 13 if pol == 0 else 3
    out = np.empty(count, dtype=np.uint8)
    for i in range(count):
        out[i] = state[14]
        feedback = state[14] ^ state[tap]
        state = [feedback] + state[:14]
    return out


def known_symbols(frame, pol):
    """Training and pilot symbols of one polarization."""
    bits = lfsr_bits(pol, 2 * (frame.train + frame.pilots))
    sym = (1 - 2.0 * bits[0::2] + 1j * (1 - 2.0 * bits[1::2])) / np.sqrt(2)
    return sym[: frame.train], sym[frame.train:]


def map_bits(bpd, bits):
    """bits shaped (n, 2*bpd), I bits then Q bits, first bit the sign."""
    weights = 1 << np.arange(bpd - 1, -1, -1)
    i_idx = bits[:, :bpd] @ weights
    q_idx = bits[:, bpd:] @ weights
    return (LEVELS[bpd][i_idx] + 1j * LEVELS[bpd][q_idx]) * NORM[bpd]


def hard_bits(bpd, sym):
    """nearest-point decisions, the sign of a max-log llr"""
    levels = LEVELS[bpd] * NORM[bpd]
    out = np.empty((len(sym), 2 * bpd), dtype=np.uint8)
    for dim, value in enumerate((sym.real, sym.imag)):
        idx = np.argmin(np.abs(value[:, None] - levels[None, :]), axis=1)
        for b in range(bpd):
            out[:, dim * bpd + b] = (idx >> (bpd - 1 - b)) & 1
    return out


def maxlog_llr(bpd, sym, scale=1.0):
    levels = LEVELS[bpd] * NORM[bpd]
    idx = np.arange(len(levels))
    out = np.empty((len(sym), 2 * bpd))
    for dim, value in enumerate((sym.real, sym.imag)):
        dist = (value[:, None] - levels[None, :]) ** 2
        for b in range(bpd):
            one = ((idx >> (bpd - 1 - b)) & 1).astype(bool)
            out[:, dim * bpd + b] = (dist[:, one].min(axis=1) - dist[:, ~one].min(axis=1)) * scale
    return out


def superframe(frame, data_bits):
    """symbols of both polarizations from the data bits in llr bus order"""
    tags = frame.tags()
    bps = 2 * frame.bpd
    per_time = data_bits.reshape(-1, 2, bps)
    sym = np.empty((2, frame.length), dtype=complex)
    for pol in range(2):
        train, pilots = known_symbols(frame, pol)
        sym[pol, tags == 2] = train
        sym[pol, tags == 1] = pilots
        sym[pol, tags == 0] = map_bits(frame.bpd, per_time[:, pol, :])
    return sym


def pack(frame, llrs):
    per_word = 12 * frame.syms
    words = -(-len(llrs) // per_word)
    out = np.zeros(words * per_word, dtype=llrs.dtype)
    out[: len(llrs)] = llrs
    sof = np.zeros(words, dtype=np.uint8)
    sof[0] = 1
    return out.reshape(words, per_word), sof


def theory_ber(fmt, esn0_db):
    """Gray square QAM in AWGN, closed form of Cho and Yoon."""
    m = 4 ** (fmt + 1)
    root = int(np.sqrt(m))
    snr = 10 ** (np.asarray(esn0_db, dtype=float) / 10)
    total = 0.0
    kmax = int(np.log2(root))
    for k in range(1, kmax + 1):
        part = 0.0
        for i in range(int((1 - 2.0 ** -k) * root)):
            w = (-1) ** int(i * 2 ** (k - 1) / root) * (2 ** (k - 1) - int(i * 2 ** (k - 1) / root + 0.5))
            part = part + w * erfc((2 * i + 1) * np.sqrt(3 * snr / (2 * (m - 1))))
        total = total + part / root
    return total / kmax


def theory_esn0_db(fmt, ber):
    lo, hi = -10.0, 40.0
    for _ in range(80):
        mid = 0.5 * (lo + hi)
        if theory_ber(fmt, mid) > ber:
            lo = mid
        else:
            hi = mid
    return 0.5 * (lo + hi)


def rrc(beta, sps=SPS, span=32):
    t = np.arange(-span * sps, span * sps + 1) / sps
    h = np.empty_like(t)
    for i, x in enumerate(t):
        if abs(x) < 1e-12:
            h[i] = 1 - beta + 4 * beta / np.pi
        elif abs(abs(x) - 1 / (4 * beta)) < 1e-9:
            h[i] = beta / np.sqrt(2) * ((1 + 2 / np.pi) * np.sin(np.pi / (4 * beta))
                                        + (1 - 2 / np.pi) * np.cos(np.pi / (4 * beta)))
        else:
            h[i] = (np.sin(np.pi * x * (1 - beta)) + 4 * beta * x * np.cos(np.pi * x * (1 + beta))) / (
                np.pi * x * (1 - (4 * beta * x) ** 2))
    return h * np.sqrt(sps / np.sum(h ** 2))


def rrc_response(f, beta):
    """root-raised-cosine amplitude at frequency f in units of the symbol rate"""
    lo, hi = (1 - beta) / 2, (1 + beta) / 2
    rc = np.where(f <= lo, 1.0, np.where(f >= hi, 0.0, 0.5 * (1 + np.cos(np.pi / beta * (f - lo)))))
    return np.sqrt(rc)


def cd_phase(cd_psnm, f):
    """fiber dispersion phase in radians at baseband frequency f"""
    return np.pi * LAMBDA ** 2 * (cd_psnm * 1e-3) * f ** 2 / LIGHT


def random_unitary(rng):
    a = np.arccos(np.sqrt(rng.uniform()))
    p1, p2 = rng.uniform(0, 2 * np.pi, 2)
    return np.array([[np.cos(a) * np.exp(1j * p1), -np.sin(a) * np.exp(-1j * p2)],
                     [np.sin(a) * np.exp(1j * p2), np.cos(a) * np.exp(-1j * p1)]])


def transmit(sym, beta=0.1):
    """shaped field at SPS samples per symbol, symbol m centred on sample SPS*m"""
    h = rrc(beta)
    half = len(h) // 2
    up = np.zeros((2, sym.shape[1] * SPS), dtype=complex)
    up[:, ::SPS] = sym
    return np.stack([fftconvolve(up[p], h)[half:half + up.shape[1]] for p in range(2)])


def fiber(field, baud, cd_psnm=0.0, dgd_symbols=0.0, sop_in=None, sop_out=None, delay=512):
    n = field.shape[1]
    nfft = 1 << int(np.ceil(np.log2(n + 4 * delay)))
    fs = SPS * baud
    f = np.fft.fftfreq(nfft, 1 / fs)
    spec = np.fft.fft(field, nfft, axis=1)
    common = np.exp(1j * (cd_phase(cd_psnm, f) - 2 * np.pi * f * delay / fs))
    tau = dgd_symbols / baud
    dgd = np.stack([np.exp(1j * np.pi * f * tau), np.exp(-1j * np.pi * f * tau)])
    u1 = np.eye(2) if sop_in is None else sop_in
    u2 = np.eye(2) if sop_out is None else sop_out
    mid = np.einsum("ab,bk->ak", u1, spec) * dgd
    out = np.einsum("ab,bk->ak", u2, mid) * common
    return np.fft.ifft(out, axis=1)[:, :n]


def sop_rotate(field, baud, rate, axis):
    n = np.arange(field.shape[1])
    a = rate * n / (SPS * baud) / 2
    c, s = np.cos(a), np.sin(a)
    r00 = c - 1j * s * axis[0]
    r11 = c + 1j * s * axis[0]
    r01 = -1j * s * (axis[1] - 1j * axis[2])
    r10 = -1j * s * (axis[1] + 1j * axis[2])
    return np.stack([r00 * field[0] + r01 * field[1], r10 * field[0] + r11 * field[1]])


def laser(field, baud, fo_hz, linewidth=0.0, rng=None):
    fs = SPS * baud
    n = field.shape[1]
    phase = 2 * np.pi * fo_hz / fs * np.arange(1, n + 1)
    if linewidth > 0:
        phase = phase + np.cumsum(rng.normal(0, np.sqrt(2 * np.pi * linewidth / fs), n))
    return field * np.exp(1j * phase)


def sample(field, times, taps=64):
    """band-limited value of the SPS-rate field at fractional sample times"""
    base = np.floor(times).astype(int)
    k = np.arange(-taps + 1, taps + 1)
    idx = base[:, None] + k[None, :]
    x = times[:, None] - idx
    window = np.kaiser(2 * taps + 1, 10.0)
    w = np.interp(x, np.linspace(-taps, taps, 2 * taps + 1), window)
    return np.sum(field[np.clip(idx, 0, len(field) - 1)] * np.sinc(x) * w, axis=1)


def adc(field, t0, count, sco_ppm=0.0, skew=(0, 0, 0, 0), esn0_db=None, gain=None, rms=24.0, rng=None):
    """four quantized lanes xi xq yi yq at two samples per symbol"""
    step = SPS / 2 / (1 + sco_ppm * 1e-6)
    times = t0 + step * np.arange(count)
    lanes = []
    for lane in range(4):
        v = sample(field[lane // 2], times - skew[lane] * SPS / 2)
        lanes.append(v.imag if lane & 1 else v.real)
    lanes = np.array(lanes)
    sigma = 0.0 if esn0_db is None else np.sqrt(10 ** (-esn0_db / 10))
    if gain is None:
        gain = rms / np.sqrt(0.5 + sigma ** 2)
    clean = lanes * gain
    if sigma > 0:
        lanes = lanes + rng.normal(0, sigma, lanes.shape)
    return np.clip(np.round(lanes * gain), -128, 127), clean, gain


class Receiver:
    def __init__(self, frame, baud, cd_psnm, taps=21, angles=32, window=16, matched=False, rolloff=0.1):
        self.matched = matched
        self.rolloff = rolloff
        self.frame = frame
        self.baud = baud
        self.cd_psnm = cd_psnm
        self.taps = taps
        self.angles = angles
        self.window = window
        self.slip_pilots = 4

    def dispersion(self, x):
        n = x.shape[1]
        f = np.fft.fftfreq(n, 1 / (2 * self.baud))
        h = np.exp(-1j * cd_phase(self.cd_psnm, f))
        if self.matched:
            h = h * rrc_response(np.abs(f) / self.baud, self.rolloff)
        return np.fft.ifft(np.fft.fft(x, axis=1) * h, axis=1)

    def segments(self, x):
        ntap = self.taps
        x = x / np.sqrt(np.mean(np.abs(x) ** 2, axis=1, keepdims=True))
        nsym = (x.shape[1] - ntap) // 2
        idx = 2 * np.arange(nsym)[:, None] + np.arange(ntap)[None, :]
        return x[:, idx][:, :, ::-1]

    def blind(self, seg, block=8):
        """CMA on the X row, Y row seeded orthogonal to it, then CMA or RDE on both"""
        ntap = self.taps
        nsym = seg.shape[1]
        h = np.zeros((2, 2, ntap), dtype=complex)
        h[0, 0, ntap // 2] = 1
        levels = LEVELS[self.frame.bpd] * NORM[self.frame.bpd]
        pts = (levels[:, None] + 1j * levels[None, :]).ravel()
        radii = np.unique(np.round(np.abs(pts), 9))
        r_cma = np.mean(np.abs(pts) ** 4) / np.mean(np.abs(pts) ** 2)

        def run(start, stop, mu, mode, rows):
            for k in range(start, stop, block):
                u = seg[:, k:k + block, :]
                y = np.einsum("abt,bkt->ak", h, u)
                mag2 = np.abs(y) ** 2
                if mode == "cma":
                    target = r_cma
                else:
                    target = radii[np.argmin(np.abs(np.sqrt(mag2)[..., None] - radii), axis=-1)] ** 2
                e = y * (mag2 - target)
                grad = np.einsum("ak,bkt->abt", e, np.conj(u)) / u.shape[1]
                h[rows] -= mu * grad[rows]

        n1 = min(8000, nsym // 2)
        run(0, n1, 2e-3, "cma", slice(0, 1))
        run(0, n1, 1e-3, "cma", slice(0, 1))
        h[1, 0] = -np.conj(h[0, 1][::-1])
        h[1, 1] = np.conj(h[0, 0][::-1])
        run(0, nsym, 1e-3, "cma", slice(0, 2))
        run(0, nsym, 5e-4, "cma", slice(0, 2))
        if self.frame.format > 0:
            run(0, nsym, 3e-4, "rde", slice(0, 2))
            run(0, nsym, 1e-4, "rde", slice(0, 2))
        return h

    def lms(self, seg, desired):
        """converged decision-directed solution, the least-squares fit of the
        taps to the decisions with the carrier phase put back"""
        u = np.concatenate([seg[0], seg[1]], axis=1)
        h = np.empty((2, 2, self.taps), dtype=complex)
        for a in range(2):
            sol = np.linalg.lstsq(u, desired[a], rcond=None)[0]
            h[a, 0], h[a, 1] = sol[: self.taps], sol[self.taps:]
        return h

    def decide(self, z):
        levels = LEVELS[self.frame.bpd] * NORM[self.frame.bpd]
        near = [levels[np.argmin(np.abs(v[..., None] - levels), axis=-1)] for v in (z.real, z.imag)]
        return near[0] + 1j * near[1]

    def synchronize(self, y):
        """start of the first whole superframe and the training of each output"""
        frame = self.frame
        train = [known_symbols(frame, p)[0] for p in range(2)]
        d = y[:, 1:] * np.conj(y[:, :-1])
        best = {}
        for out in range(2):
            for pol in range(2):
                td = train[pol][1:] * np.conj(train[pol][:-1])
                corr = np.abs(fftconvolve(d[out], np.conj(td[::-1]), mode="valid"))
                head = corr[: frame.length]
                best[(out, pol)] = (head.max(), int(np.argmax(head)))
        swap = best[(0, 1)][0] + best[(1, 0)][0] > best[(0, 0)][0] + best[(1, 1)][0]
        order = [1, 0] if swap else [0, 1]
        z = y[order]
        starts = [best[(order[p], p)][1] for p in range(2)]
        return z, starts, order

    def frequency(self, z, starts):
        frame = self.frame
        n = z.shape[1]
        acc = 0
        for pol in range(2):
            train, pilots = known_symbols(frame, pol)
            for s in range(starts[pol], n - frame.length, frame.length):
                r = z[pol, s:s + frame.train] * np.conj(train)
                acc = acc + np.sum(r[1:] * np.conj(r[:-1]))
        w = np.angle(acc)
        z = z * np.exp(-1j * w * np.arange(n))
        acc = 0
        pos = np.nonzero(frame.tags() == 1)[0]
        for pol in range(2):
            train, pilots = known_symbols(frame, pol)
            for s in range(starts[pol], n - frame.length, frame.length):
                r = z[pol, s + pos] * np.conj(pilots)
                acc = acc + np.sum(r[1:] * np.conj(r[:-1]))
        w2 = np.angle(acc) / frame.pilot_k
        return z * np.exp(-1j * w2 * np.arange(n)), w + w2

    def phase(self, z, starts):
        frame = self.frame
        levels = LEVELS[frame.bpd] * NORM[frame.bpd]
        test = (np.arange(self.angles) / self.angles - 0.5) * (np.pi / 2)
        kernel = np.ones(2 * self.window + 1)
        out = np.empty_like(z)
        pos = np.nonzero(frame.tags() == 1)[0]
        for pol in range(2):
            rot = z[pol][:, None] * np.exp(1j * test)[None, :]
            dist = 0
            for value in (rot.real, rot.imag):
                dist = dist + np.min((value[..., None] - levels) ** 2, axis=-1)
            score = np.apply_along_axis(lambda c: np.convolve(c, kernel, mode="same"), 0, dist)
            theta = np.unwrap(test[np.argmin(score, axis=1)] * 4) / 4
            corrected = z[pol] * np.exp(1j * theta)
            # quarter-turn ambiguity and slips from the mean error of nearby pilots
            _, pilots = known_symbols(frame, pol)
            n = len(corrected)
            first = starts[pol] % frame.length - frame.length
            where, ref = [], []
            for s in range(first, n, frame.length):
                p = s + pos
                ok = (p >= 0) & (p < n)
                where.append(p[ok])
                ref.append(pilots[ok])
            where = np.concatenate(where)
            err = corrected[where] * np.conj(np.concatenate(ref))
            smooth = np.convolve(err, np.ones(self.slip_pilots), mode="same")
            quarter = np.round(np.angle(smooth) / (np.pi / 2))
            segment = np.clip(np.searchsorted(where, np.arange(n), side="right") - 1, 0, len(where) - 1)
            corrected = corrected * np.exp(-1j * quarter[segment] * np.pi / 2)
            out[pol] = corrected
        return out

    def run(self, adc_lanes, trim=2048, dd_passes=1):
        x = np.stack([adc_lanes[0] + 1j * adc_lanes[1], adc_lanes[2] + 1j * adc_lanes[3]])
        seg = self.segments(self.dispersion(x)[:, trim:-trim])
        h = self.blind(seg)
        for it in range(dd_passes + 1):
            y = np.einsum("abt,bkt->ak", h, seg)
            rms = np.sqrt(np.mean(np.abs(y) ** 2, axis=1, keepdims=True))
            z, starts, order = self.synchronize(y / rms)
            zf, w = self.frequency(z, starts)
            zc = self.phase(zf, starts)
            if it == dd_passes:
                break
            desired = np.empty_like(y)
            desired[order] = self.decide(zc) * (z / zc) * rms[order]
            h = self.lms(seg, desired)
        return zc, starts, w


def frame_bits(frame, z, starts, candidates):
    """bit errors of every whole superframe against the best of the candidates"""
    tags = frame.tags()
    results = []
    s = starts[0]
    while s + frame.length <= z.shape[1] and starts[1] + (s - starts[0]) + frame.length <= z.shape[1]:
        s1 = starts[1] + (s - starts[0])
        rx = [z[0, s:s + frame.length][tags == 0], z[1, s1:s1 + frame.length][tags == 0]]
        hard = np.stack([hard_bits(frame.bpd, rx[p]) for p in range(2)], axis=1).reshape(-1)
        errs = [int(np.sum(hard != c)) for c in candidates]
        results.append((int(np.argmin(errs)), min(errs), len(hard)))
        s += frame.length
    return results
