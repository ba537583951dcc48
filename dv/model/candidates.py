"""Labelled cluster candidates and their 16 features, in fixed point and in float."""

import numpy as np

WINDOW = 5
ETA_ROWS = 24
ET_MAX = 4095
FEATURE_MAX = 65535
NUM_FEATURES = 16
# Features formed by a rounded quotient, so a float value can sit on a tie between two steps.
# Every other feature is an exact sum or count and equals its float value below the clamp.
ROUNDED = (5, 6, 7, 8, 9, 10, 11)

def _rne_div_int(num, den):
    """Round num/den to nearest, ties to even, for Python ints num >= 0, den > 0."""
    q, r = divmod(num, den)
    if 2 * r > den or (2 * r == den and q & 1):
        q += 1
    return q


# RECIPROCAL SEED TABLE
RECIP_TABLE = np.array([_rne_div_int(1 << 30, 1024 + i) for i in range(1025)], dtype=np.int64)


def rne_shift(x, s):
    """rne(x / 2^s) for nonnegative int64 arrays and s >= 1."""
    x = np.asarray(x, dtype=np.int64)
    s = np.asarray(s, dtype=np.int64)
    q = x >> s
    r = x - (q << s)
    half = np.int64(1) << (s - 1)
    return q + ((r > half) | ((r == half) & ((q & 1) == 1))).astype(np.int64)


def floor_log2(d):
    d = np.asarray(d, dtype=np.int64)
    k = np.zeros_like(d)
    for bit in range(20, -1, -1):
        k = np.where((k == 0) & (d >> bit > 0), bit, k)
    return k


def rq(num, den, frac):
    """Rounded quotient num*2^frac/den through the seed table and one Newton-Raphson step."""
    num = np.asarray(num, dtype=np.int64)
    den = np.asarray(den, dtype=np.int64)
    if np.any(den < 1) or np.any(den >= 1 << 21) or np.any(num < 0):
        raise ValueError("RQ operand out of range")
    k = floor_log2(den)
    m = den << (23 - k)
    a = m >> 13
    r = m & ((1 << 13) - 1)
    a = a + ((r > (1 << 12)) | ((r == (1 << 12)) & ((a & 1) == 1))).astype(np.int64)
    y0 = RECIP_TABLE[a - 1024]
    p = (m * y0) >> 23
    c = (1 << 21) - p
    y1 = (y0 * c) >> 20
    return rne_shift(num * y1, k + 20 - frac)


def sat16(x):
    return np.minimum(x, FEATURE_MAX)


# CANDIDATE GENERATION
def _rings():
    offset = np.arange(WINDOW) - 2
    d_eta, d_phi = np.meshgrid(offset, offset, indexing="ij")
    ring = np.maximum(np.abs(d_eta), np.abs(d_phi))
    return ring == 1, ring == 2


def _saturate_and_clip(rng, et):
    """Saturated towers, the tower range, and a seed that stays a local maximum of at least one count."""
    count = et.shape[0]
    inner, outer = _rings()
    saturated = rng.random(count) < 0.01
    et[saturated, 2, 2] = ET_MAX
    spill = saturated[:, None, None] & inner[None] & (rng.random((count, WINDOW, WINDOW)) < 0.3)
    et[spill] = ET_MAX

    et = np.clip(et, 0, ET_MAX)
    et[:, 2, 2] = np.maximum(et[:, 2, 2], 1)
    centre = et[:, 2, 2][:, None, None]
    return np.where(inner[None] | outer[None], np.minimum(et, centre), et)


def _quality_and_edges(rng, eta, et, had, fine):
    """Quality codes, a gated lane pair and the rows outside the grid, as the tower dict."""
    count = et.shape[0]
    quality = rng.choice(3, (count, WINDOW, WINDOW), p=[0.97, 0.02, 0.01]).astype(np.int64)

    # Gated lane: an aligned eta pair away from the seed reads zero with quality 3
    gated = rng.random(count) < 0.03
    pair_base = (eta // 2) * 2 + np.where(rng.random(count) < 0.5, -2, 2)
    for row in range(WINDOW):
        abs_eta = eta + row - 2
        hit = gated & ((abs_eta == pair_base) | (abs_eta == pair_base + 1))
        et[hit, row, :] = 0
        had[hit, row, :] = 0
        fine[hit, row, :] = 0
        quality[hit, row, :] = 3

    # Rows outside the grid read all zero
    for row in range(WINDOW):
        abs_eta = eta + row - 2
        out = (abs_eta < 0) | (abs_eta >= ETA_ROWS)
        et[out, row, :] = 0
        had[out, row, :] = 0
        fine[out, row, :] = 0
        quality[out, row, :] = 0

    return {"et": et, "had": had, "fine": fine, "quality": quality}


def generate(count, seed):
    """Return (towers, eta, label): towers is a dict of int64 arrays of shape (count, 5, 5)."""
    rng = np.random.default_rng(seed)
    label = (rng.random(count) < 0.5).astype(np.int64)
    eta = rng.integers(0, ETA_ROWS, count)
    sig = label == 1

    # Seed energy, log-uniform
    lo = np.where(sig, np.log(8.0), np.log(4.0))
    hi = np.where(sig, np.log(2500.0), np.log(1800.0))
    seed_et = np.exp(lo + (hi - lo) * rng.random(count))

    # Shape class: compact, wide or hadronic, with a share of look-alikes
    em_like = np.where(sig, rng.random(count) < 0.9, rng.random(count) < 0.2)
    inner, outer = _rings()

    frac = np.zeros((count, WINDOW, WINDOW))
    core = rng.exponential(0.07, (count, WINDOW, WINDOW))
    wide = rng.uniform(0.05, 0.9, (count, WINDOW, WINDOW))
    frac += np.where(em_like[:, None, None], core, wide) * inner
    frac += np.where(em_like[:, None, None], 0.2 * core, 0.5 * wide) * outer
    # One shared neighbour for electrons that hit a tower edge
    partner = rng.integers(0, 8, count)
    neighbour_eta = np.array([1, 1, 1, 2, 2, 3, 3, 3])
    neighbour_phi = np.array([1, 2, 3, 1, 3, 1, 2, 3])
    share = rng.uniform(0.0, 0.6, count) * (rng.random(count) < 0.4)
    frac[np.arange(count), neighbour_eta[partner], neighbour_phi[partner]] += share
    frac[:, 2, 2] = 1.0
    et = seed_et[:, None, None] * frac

    # Pileup noise, heavier for background
    noise_rate = np.where(sig, 0.25, 0.5) + 0.3 * (rng.random(count) < 0.15)
    noise_mean = np.where(sig, 2.5, 5.0)
    noise = rng.exponential(1.0, (count, WINDOW, WINDOW)) * noise_mean[:, None, None]
    noise *= rng.random((count, WINDOW, WINDOW)) < noise_rate[:, None, None]
    et = np.rint(et + noise).astype(np.int64)

    et = _saturate_and_clip(rng, et)

    # Hadronic code: low for EM showers, spread for hadronic ones
    had_em = rng.choice(8, (count, WINDOW, WINDOW), p=[0.62, 0.2, 0.1, 0.04, 0.02, 0.01, 0.005, 0.005])
    had_jet = rng.choice(8, (count, WINDOW, WINDOW), p=[0.1, 0.1, 0.15, 0.15, 0.15, 0.15, 0.1, 0.1])
    hadronic = np.where(sig, rng.random(count) < 0.05, ~em_like | (rng.random(count) < 0.5))
    had = np.where(hadronic[:, None, None], had_jet, had_em).astype(np.int64)

    fine_prob = np.where(em_like, 0.8, 0.3)
    fine = ((rng.random((count, WINDOW, WINDOW)) < fine_prob[:, None, None]) & (et > 20)).astype(np.int64)

    towers = _quality_and_edges(rng, eta, et, had, fine)
    return towers, eta.astype(np.int64), label


# TAUS AND PHOTONS
# Populations of the mixed set, which holds the candidates of generate() as its rest
REST = 0
TAU = 1
PHOTON = 2
MIX = (0.5, 0.25, 0.25)

NEIGHBOUR_ETA = np.array([1, 1, 1, 2, 2, 3, 3, 3])
NEIGHBOUR_PHI = np.array([1, 2, 3, 1, 3, 1, 2, 3])


def _generate_taus(rng, eta):
    """Narrow hadronic showers: the seed and up to two hot neighbours, with high hadronic codes."""
    count = eta.shape[0]
    inner, outer = _rings()
    seed_et = np.exp(np.log(10.0) + (np.log(1500.0) - np.log(10.0)) * rng.random(count))

    frac = np.zeros((count, WINDOW, WINDOW))
    frac += rng.exponential(0.04, (count, WINDOW, WINDOW)) * inner
    frac += rng.exponential(0.01, (count, WINDOW, WINDOW)) * outer
    rows = np.arange(count)
    prongs = rng.choice(3, count, p=[0.45, 0.35, 0.2])
    order = np.argsort(rng.random((count, 8)), axis=1)
    hot = np.zeros((count, WINDOW, WINDOW), dtype=bool)
    for extra in range(2):
        chosen = extra < prongs
        position = order[:, extra]
        frac[rows[chosen], NEIGHBOUR_ETA[position[chosen]], NEIGHBOUR_PHI[position[chosen]]] = rng.uniform(
            0.25, 0.9, int(chosen.sum())
        )
        hot[rows[chosen], NEIGHBOUR_ETA[position[chosen]], NEIGHBOUR_PHI[position[chosen]]] = True
    frac[:, 2, 2] = 1.0
    hot[:, 2, 2] = True
    et = seed_et[:, None, None] * frac

    noise = rng.exponential(3.5, (count, WINDOW, WINDOW)) * (rng.random((count, WINDOW, WINDOW)) < 0.35)
    et = _saturate_and_clip(rng, np.rint(et + noise).astype(np.int64))

    # A neutral pion share keeps the hadronic code of some hot towers low
    had_hot = rng.choice(8, (count, WINDOW, WINDOW), p=[0.04, 0.06, 0.1, 0.15, 0.2, 0.2, 0.15, 0.1])
    had_soft = rng.choice(8, (count, WINDOW, WINDOW), p=[0.3, 0.2, 0.15, 0.1, 0.1, 0.05, 0.05, 0.05])
    neutral = hot & (rng.random((count, WINDOW, WINDOW)) < 0.2)
    had = np.where(hot & ~neutral, had_hot, had_soft).astype(np.int64)

    fine = ((rng.random((count, WINDOW, WINDOW)) < 0.25) & (et > 20)).astype(np.int64)
    return _quality_and_edges(rng, eta, et, had, fine)


def _generate_photons(rng, eta):
    """Compact isolated EM showers with little hadronic energy, a share of them converted."""
    count = eta.shape[0]
    inner, outer = _rings()
    seed_et = np.exp(np.log(8.0) + (np.log(2500.0) - np.log(8.0)) * rng.random(count))

    frac = np.zeros((count, WINDOW, WINDOW))
    core = rng.exponential(0.04, (count, WINDOW, WINDOW))
    frac += core * inner + 0.1 * core * outer
    # Converted photons open up in phi like an electron pair
    converted = rng.random(count) < 0.2
    side = np.where(rng.random(count) < 0.5, 1, 3)
    frac[converted, 2, side[converted]] += rng.uniform(0.1, 0.5, int(converted.sum()))
    frac[:, 2, 2] = 1.0
    et = seed_et[:, None, None] * frac

    noise = rng.exponential(2.0, (count, WINDOW, WINDOW)) * (rng.random((count, WINDOW, WINDOW)) < 0.2)
    et = _saturate_and_clip(rng, np.rint(et + noise).astype(np.int64))

    had = rng.choice(8, (count, WINDOW, WINDOW), p=[0.8, 0.12, 0.05, 0.02, 0.01, 0.0, 0.0, 0.0]).astype(np.int64)
    fine = ((rng.random((count, WINDOW, WINDOW)) < 0.9) & (et > 20)).astype(np.int64)
    return _quality_and_edges(rng, eta, et, had, fine)


def generate_mixed(count, seed):
    """Return (towers, eta, kind): the candidates of generate() beside taus and photons.

    kind is REST (the electrons and jets of generate), TAU or PHOTON. The rest is drawn by
    generate() from a seed taken here, so the ensemble-0 sets do not depend on this function.
    """
    rng = np.random.default_rng(seed)
    kind = rng.choice(len(MIX), count, p=MIX).astype(np.int64)
    eta = rng.integers(0, ETA_ROWS, count).astype(np.int64)
    rest_seed = int(rng.integers(1 << 31))
    towers = {k: np.zeros((count, WINDOW, WINDOW), dtype=np.int64) for k in ("et", "had", "fine", "quality")}

    rest, rest_eta, _ = generate(int((kind == REST).sum()), rest_seed)
    eta[kind == REST] = rest_eta
    parts = {
        REST: rest,
        TAU: _generate_taus(rng, eta[kind == TAU]),
        PHOTON: _generate_photons(rng, eta[kind == PHOTON]),
    }
    for population, part in parts.items():
        for key in towers:
            towers[key][kind == population] = part[key]
    return towers, eta, kind


# WINDOW SUMS
def _sums(towers, eta):
    et = towers["et"]
    had = towers["had"]
    hadet = et * had
    offset = np.arange(WINDOW) - 2
    d_eta, d_phi = np.meshgrid(offset, offset, indexing="ij")
    return {
        "e0": et[:, 2, 2],
        "e3": et[:, 1:4, 1:4].sum(axis=(1, 2)),
        "e5": et.sum(axis=(1, 2)),
        "h3": hadet[:, 1:4, 1:4].sum(axis=(1, 2)),
        "h5": hadet.sum(axis=(1, 2)),
        "s1_eta": (et * d_eta).sum(axis=(1, 2)),
        "s2_eta": (et * d_eta * d_eta).sum(axis=(1, 2)),
        "s1_phi": (et * d_phi).sum(axis=(1, 2)),
        "s2_phi": (et * d_phi * d_phi).sum(axis=(1, 2)),
        "box": np.max(
            np.stack(
                [
                    et[:, 1:3, 1:3].sum(axis=(1, 2)),
                    et[:, 1:3, 2:4].sum(axis=(1, 2)),
                    et[:, 2:4, 1:3].sum(axis=(1, 2)),
                    et[:, 2:4, 2:4].sum(axis=(1, 2)),
                ]
            ),
            axis=0,
        ),
        "fold": np.where(eta < 12, 11 - eta, eta - 12),
        "fine3": towers["fine"][:, 1:4, 1:4].sum(axis=(1, 2)),
        "qual5": (towers["quality"] != 0).sum(axis=(1, 2)),
    }


def _moment_fixed(s1, s2, e5):
    m1 = np.sign(s1) * rq(np.abs(s1), e5, 13)
    m2 = rq(s2, e5, 13)
    return sat16(np.maximum(0, m2 - rne_shift(m1 * m1, 13)))


def features_fixed(towers, eta):
    """The 16 features exactly as the feature builder forms them (int64, 0..65535)."""
    s = _sums(towers, eta)
    f = np.zeros((len(eta), NUM_FEATURES), dtype=np.int64)
    f[:, 0] = s["e0"]
    f[:, 1] = sat16(s["e3"])
    f[:, 2] = sat16(s["e5"])
    f[:, 3] = sat16(s["h3"])
    f[:, 4] = sat16(s["h5"])
    f[:, 5] = sat16(rq(s["e5"] - s["e3"], s["e3"], 8))
    f[:, 6] = rq(s["h3"], 8 * s["e3"], 15)
    f[:, 7] = rq(s["h5"], 8 * s["e5"], 15)
    f[:, 8] = _moment_fixed(s["s1_eta"], s["s2_eta"], s["e5"])
    f[:, 9] = _moment_fixed(s["s1_phi"], s["s2_phi"], s["e5"])
    f[:, 10] = rq(s["e3"], s["e5"], 15)
    f[:, 11] = rq(s["e0"], s["e3"], 15)
    f[:, 12] = s["box"]
    f[:, 13] = s["fold"]
    f[:, 14] = s["fine3"]
    f[:, 15] = s["qual5"]
    if np.any(f < 0) or np.any(f > FEATURE_MAX):
        raise ValueError("fixed-point feature outside 16 bits")
    return f


def _moment_float(s1, s2, e5):
    m1 = s1 / e5 * 8192.0
    m2 = s2 / e5 * 8192.0
    return np.minimum(np.maximum(0.0, m2 - m1 * m1 / 8192.0), FEATURE_MAX)


def features_float(towers, eta):
    """The same 16 features as real numbers in the same units, with the same clamp."""
    s = {k: v.astype(np.float64) for k, v in _sums(towers, eta).items()}
    f = np.zeros((len(eta), NUM_FEATURES), dtype=np.float64)
    f[:, 0] = s["e0"]
    f[:, 1] = np.minimum(s["e3"], FEATURE_MAX)
    f[:, 2] = np.minimum(s["e5"], FEATURE_MAX)
    f[:, 3] = np.minimum(s["h3"], FEATURE_MAX)
    f[:, 4] = np.minimum(s["h5"], FEATURE_MAX)
    f[:, 5] = np.minimum((s["e5"] - s["e3"]) / s["e3"] * 256.0, FEATURE_MAX)
    f[:, 6] = s["h3"] / (8.0 * s["e3"]) * 32768.0
    f[:, 7] = s["h5"] / (8.0 * s["e5"]) * 32768.0
    f[:, 8] = _moment_float(s["s1_eta"], s["s2_eta"], s["e5"])
    f[:, 9] = _moment_float(s["s1_phi"], s["s2_phi"], s["e5"])
    f[:, 10] = s["e3"] / s["e5"] * 32768.0
    f[:, 11] = s["e0"] / s["e3"] * 32768.0
    f[:, 12] = s["box"]
    f[:, 13] = s["fold"]
    f[:, 14] = s["fine3"]
    f[:, 15] = s["qual5"]
    return f


# ROUNDING TIES
def ties(real):
    """Per feature, the candidates whose float value lies exactly halfway between two steps.

    Returns two boolean arrays of the shape of real: ties of the float64 value, and values that
    only the float32 cast of the onnxruntime input puts on a tie.
    """
    exact = (real - np.floor(real)) == 0.5
    real32 = real.astype(np.float32)
    cast = ((real32 - np.floor(real32)) == np.float32(0.5)) & ~exact
    return exact, cast
