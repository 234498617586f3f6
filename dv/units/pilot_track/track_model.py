"""Bit-exact model of the pilot tracker, written from its section of the
arithmetic specification."""

import math

NUM_PILOTS = 16
MOD16 = 1 << 16
MOD24 = 1 << 24
MOD32 = 1 << 32
HALF_SAMPLE = 1 << 28
ONE_SAMPLE = 1 << 29
SLOPE_LIMIT = 1 << 30
RATE_LIMIT = 1 << 28
K_CONSTANT = {0: 29127, 1: 26214}


def rnd(value, shift):
    return (value + (1 << (shift - 1))) >> shift


def sat(value, width):
    high = (1 << (width - 1)) - 1
    return max(-high - 1, min(high, value))


def clamp(value, limit):
    return max(-limit, min(limit, value))


def wrap(value, width):
    value &= (1 << width) - 1
    return value - (1 << width) if value >> (width - 1) else value


def signed_bin(bin_index):
    return bin_index - 512 if bin_index >= 256 else bin_index


def cordic_angle(x, y, in_width=18, iterations=16):
    """Angle of (x, y) in 2^-16 turns by the shared vectoring CORDIC (four
    guard bits on x and y, six on the angle, round half up at the end)."""
    guard_xy, guard_z = 4, 6
    z_width = 16 + guard_z
    atan = [int(math.floor(math.atan(2.0**-i) / (2 * math.pi) * (1 << z_width) + 0.5)) for i in range(iterations)]
    quarter = 1 << (z_width - 2)
    xw, yw = x << guard_xy, y << guard_xy
    if x >= 0:
        xi, yi, z = xw, yw, 0
    elif y >= 0:
        xi, yi, z = yw, -xw, quarter
    else:
        xi, yi, z = -yw, xw, -quarter
    for i in range(iterations):
        if yi >= 0:
            xi, yi, z = xi + (yi >> i), yi - (xi >> i), z + atan[i]
        else:
            xi, yi, z = xi - (yi >> i), yi + (xi >> i), z - atan[i]
    z &= (1 << z_width) - 1
    angle = ((z >> guard_z) + ((z >> (guard_z - 1)) & 1)) & (MOD16 - 1)
    return wrap(angle, 16)


def normalized_angle(re, im):
    """Normalize a 32-bit complex word by the common redundant sign bits and
    take the angle of its top 18 bits."""
    re, im = wrap(re, 32), wrap(im, 32)
    shift = 31
    for s in range(32):
        if not (-(1 << 31) <= (re << s) < (1 << 31) and -(1 << 31) <= (im << s) < (1 << 31)):
            shift = s - 1
            break
    x = wrap(re << shift, 32) >> 14
    y = wrap(im << shift, 32) >> 14
    return cordic_angle(x, y)


def pilot_angle(bins, chans, qpsk, ant_mask):
    """Angle theta_j of one pilot from its bins and estimates per antenna."""
    z_re = z_im = 0
    for a, ((y_re, y_im), (h_re, h_im)) in enumerate(zip(bins, chans)):
        if not (ant_mask >> a) & 1:
            continue
        z_re += (y_re * h_re + y_im * h_im) >> 4
        z_im += (y_im * h_re - y_re * h_im) >> 4
    s_i = -1 if qpsk & 1 else 1
    s_q = -1 if qpsk & 2 else 1
    return normalized_angle(s_i * z_re + s_q * z_im, s_i * z_im - s_q * z_re)


class Normalizer:
    def __init__(self, pilot_bins):
        k = [signed_bin(b) for b in pilot_bins]
        self.k = k
        self.sk = sum(k)
        self.centred = [16 * v - self.sk for v in k]
        self.skk = sum(c * c for c in self.centred)
        self.x = self.skk.bit_length() - 1
        self.inv = (1 << 46) // (self.skk << (29 - self.x))


class Tracker:
    """Filter state of the tracker, stepped once per data symbol."""

    def __init__(self, pilot_bins):
        self.norm = Normalizer(pilot_bins)
        self.ph = self.fr = self.sl = self.rt = 0
        self.nco = None
        self.nco_version = 0
        self.slip_step = None

    def start(self, chest_delta, cp_long):
        period = 640 if cp_long else 576
        d0 = sat(chest_delta, 22) if chest_delta is not None else 0
        self.fr = wrap(d0 * period, 32)
        self.ph = (self.fr >> 1) % MOD32
        self.sl = self.rt = 0
        self.nco = (1, d0 * period, (d0 * 511) >> 1)
        self.nco_version = 1
        self.slip_step = None

    def step(self, theta_by_index, tag, settings, chest_delta=None):
        """theta_by_index maps table entry to angle, settings holds the four
        gains, nco_en, slip_en and cp_long. Returns a dict with phase, slope,
        correction (or None) and slip_late (or None)."""
        gp, gf, gs, gr, nco_en, slip_en, cp_long = settings
        if tag["index"] == 0:
            self.start(chest_delta, cp_long)

        # Predict
        c = self.nco is not None and tag["nco_ver"] == self.nco[0]
        l = self.slip_step is not None and tag["slip"] == 1
        php = (self.ph + self.fr - (self.nco[2] if c else 0)) % MOD32
        frp = wrap(self.fr - (self.nco[1] if c else 0), 32)
        slp = clamp(self.sl + self.rt + (self.slip_step if l else 0), SLOPE_LIMIT)
        if c:
            self.nco = None
        if l:
            self.slip_step = None
        phq = rnd(php, 16) % MOD16
        slq = sat(rnd(slp, 14), 16)

        # Fit
        se = ske = 0
        for j in range(NUM_PILOTS):
            k = self.norm.k[j]
            pred = (((phq << 8) + 128 + slq * k) % MOD24) >> 8
            e = max(-8192, min(8191, wrap(theta_by_index[j] - pred, 16)))
            se += e
            ske += self.norm.centred[j] * e
        p7 = ske >> 7
        ds = sat(rnd(p7 * self.norm.inv, self.norm.x - 2), 16)
        dp = sat(rnd(se * 256 - ds * self.norm.sk, 12), 16)

        # Update
        self.ph = (php + (dp << (16 - gp))) % MOD32
        self.fr = wrap(frp + (dp << (16 - gf)), 32)
        self.sl = clamp(slp + ((ds << 14) >> gs), SLOPE_LIMIT)
        self.rt = clamp(self.rt + ((ds << 14) >> gr), RATE_LIMIT)
        result = {
            "phase": rnd(self.ph, 16) % MOD16,
            "slope": sat(rnd(self.sl, 14), 16),
            "correction": None,
            "slip_late": None,
            "dp": dp,
            "ds": ds,
        }

        # Correct the NCO
        period = 640 if cp_long else 576
        if nco_en and self.nco is None and tag["nco_ver"] == self.nco_version:
            fr_short = sat(self.fr >> 8, 24)
            delta = sat(rnd(fr_short * K_CONSTANT[cp_long], 16), 22)
            if delta != 0:
                self.nco_version = (self.nco_version + 1) % 16
                self.nco = (self.nco_version, delta * period, (delta * 511) >> 1)
                result["correction"] = delta

        # Slip the window
        if slip_en and self.slip_step is None and abs(self.sl) > HALF_SAMPLE:
            late = int(self.sl < 0)
            self.slip_step = ONE_SAMPLE if late else -ONE_SAMPLE
            result["slip_late"] = late
        return result
