# ============================================================================
# acq.py : correlator, search peaks and carrier angles of acquisition
# ============================================================================
"""Bit-exact to the acquisition specification, sections 4 to 5.3. One
symbol in, one correlation result out."""

# Header mode: (core offset c, core length L, frame length F)
CORES = {
    0: (82, 255, 4200),
    1: (42, 511, 4375),
    2: (217, 511, 4725),
}
WINDOW = 512
WARM = 511


def sat11(value):
    return max(-1024, min(1023, value))


def magnitude(re, im):
    big, small = max(abs(re), abs(im)), min(abs(re), abs(im))
    return big + (small >> 1)


def peak_offset(mode):
    core, length, _ = CORES[mode]
    return core + length - 1


def reference_signs(bits, mode):
    """q[k] for k = 1 .. L-1 (index 0 unused)."""
    core, length, _ = CORES[mode]
    return [0] + [int(bits[core + k]) ^ int(bits[core + k - 1]) for k in range(1, length)]


class Correlator:
    """State after a reference load: previous symbol zero, energy zero, and
    the differential buffer as the caller leaves it (zero here)."""

    def __init__(self, bits, mode, thresh):
        _, self.length, _ = CORES[mode]
        self.signs = reference_signs(bits, mode)
        self.thresh = thresh
        self.shift = 16 if self.length == 255 else 15
        self.previous = (0, 0)
        self.diffs = [(0, 0)] * WINDOW
        self.energy = 0
        self.count = 0

    def step(self, sample):
        """Result (re, im, mag, thresh, above) of one symbol."""
        re, im = sample
        p_re, p_im = self.previous
        d_re = sat11((re * p_re + im * p_im + 2048) >> 12)
        d_im = sat11((im * p_re - re * p_im + 2048) >> 12)
        self.previous = sample
        self.diffs = self.diffs[1:] + [(d_re, d_im)]

        # Terms k = 1 .. L-1 meet d[n - L + 1 + k]
        c_re = c_im = 0
        for k in range(1, self.length):
            v_re, v_im = self.diffs[WINDOW - self.length + k]
            if self.signs[k]:
                c_re -= v_re
                c_im -= v_im
            else:
                c_re += v_re
                c_im += v_im

        self.energy = self.energy - (self.energy >> 8) + magnitude(d_re, d_im)
        thresh = (self.energy * self.thresh) >> self.shift
        warm = self.count >= WARM
        self.count += 1
        mag = magnitude(c_re, c_im)
        return c_re, c_im, mag, thresh, warm and mag >= thresh


# ============================================================================
# Header search and first path
# ============================================================================
HDR_SPAN = {0: 420, 1: 595, 2: 945}
PATH_NUM = 20
PATH_DEN = 32
PATH_REFINE = 2
CHECK_WAIT = 2
CHECK_BLOCK = 16
DROP_NUM = 8
DROP_DEN = 5
UNITY_GAIN = 0x100
FLOOR_LIMIT = 1 << 22


def path_floor(peak_mag, peak_gain=UNITY_GAIN, gain=UNITY_GAIN):
    """Smallest magnitude that counts as a path next to a peak of peak_mag
    taken at AGC gain peak_gain, for a result received at gain. A floor of
    FLOOR_LIMIT or more admits no candidate."""
    # A peak taken at zero gain would need an infinite floor
    if not peak_gain:
        return FLOOR_LIMIT
    scaled = PATH_NUM * peak_mag * gain * gain
    return min(FLOOR_LIMIT, -(-scaled // (PATH_DEN * peak_gain * peak_gain)))


def coherent_check(symbols, index, bits, mode):
    """Coherent sum of the PN core against the symbols whose last core symbol
    is symbol index, in blocks of 16 symbols aligned to the symbol count.
    Returns (sum of block magnitudes, sum of symbol magnitudes, passed)."""
    core, length, _ = CORES[mode]
    first = index - length + 1
    total = energy = 0
    acc_re = acc_im = 0
    for n in range(first, index + 1):
        re, im = symbols[n]
        term_re, term_im = re + im, im - re
        if bits[core + n - first]:
            term_re, term_im = -term_re, -term_im
        acc_re += term_re
        acc_im += term_im
        energy += magnitude(re, im)
        if n % CHECK_BLOCK == CHECK_BLOCK - 1 or n == index:
            total += magnitude(acc_re, acc_im)
            acc_re = acc_im = 0
    return total, energy, 8 * total >= 5 * energy


class FirstPath:
    """Earliest result of at least 5/8 of the peak, taken to the AGC gain of
    the result, in the span before the next header's peak, the largest of it
    and the next two results, taken when its coherent check passes. A later
    result above 8/5 of the kept one drops it and is scanned in turn."""

    def __init__(self, symbols, bits):
        self.symbols = symbols
        self.bits = bits
        self.clear()

    def clear(self):
        self.found = False
        self.index = 0
        self.mag = 0
        self.refine = 0
        self.wait = 0

    def step(self, index, mag, above, rel, ref_mag, mode, ref_gain=UNITY_GAIN, gain=UNITY_GAIN):
        if self.refine:
            self.refine -= 1
            if mag > self.mag:
                self.index, self.mag = index, mag
            if not self.refine:
                self.wait = CHECK_WAIT
            return

        # Drop by a later result
        # The drop is tested ahead of the verdict, so a result that drops a path
        # at its verdict is scanned as a candidate even when the check fails.
        if (self.wait or self.found) and DROP_NUM * self.mag < DROP_DEN * mag:
            self.clear()
        elif self.found:
            return
        elif self.wait:
            self.wait -= 1
            if not self.wait:
                self.found = coherent_check(self.symbols, self.index, self.bits, mode)[2]
            return

        # Scan
        frame = CORES[mode][2]
        early = frame - (HDR_SPAN[mode] - 1) <= rel <= frame - 3
        floor = path_floor(ref_mag, ref_gain, gain)
        if early and above and floor < FLOOR_LIMIT and mag >= floor:
            self.index, self.mag = index, mag
            self.refine = PATH_REFINE


def search_peaks(results, symbols, bits, mode):
    """Peak of the search and peak of the first confirmation window, from
    the results since the reference load and the symbols of the same count,
    for a forced mode. Each result is (mag, above) at unity AGC gain, or
    (mag, above, gain). None where the results end first."""
    frame = CORES[mode][2]
    path = FirstPath(symbols, bits)
    best_found = False
    best_index = best_mag = span = 0
    best_gain = UNITY_GAIN
    peak = None
    for index, result in enumerate(results):
        mag, above = result[:2]
        gain = result[2] if len(result) > 2 else UNITY_GAIN
        if peak is None:
            if best_found:
                path.step(index, mag, above, index - best_index, best_mag, mode, best_gain, gain)
            if best_found and span == frame - 4:
                peak, ref_mag, ref_gain = best_index, best_mag, best_gain
                best_found, best_mag = False, 0
                continue
            if above and mag > best_mag:
                best_mag, best_index, best_gain = mag, index, gain
                path.clear()
            if best_found or above:
                best_found = True
                span += 1
            continue

        rel = index - peak
        path.step(index, mag, above, rel, ref_mag, mode, ref_gain, gain)
        if not frame - 2 <= rel <= frame + 2:
            continue
        if above and (not best_found or mag > best_mag):
            best_found, best_mag, best_index = True, mag, index
        if rel == frame + 2:
            if not best_found:
                return peak, None
            return peak, path.index if path.found else best_index
    return peak, None


# ============================================================================
# Angle
# ============================================================================
ATAN = [2097152, 1238021, 654136, 332050, 166669, 83416, 41718, 20860,
        10430, 5215, 2608, 1304, 652, 326, 163, 81]


def wrap24(value):
    value &= 0xFFFFFF
    return value - (1 << 24) if value & 0x800000 else value


def cordic_angle(re, im):
    """Angle of (re, im) in turns times 2^24, signed 24 bits."""
    if re < 0:
        x, y, z = -re, -im, -(1 << 23)
    else:
        x, y, z = re, im, 0
    for i in range(16):
        if y >= 0:
            x, y, z = x + (y >> i), y - (x >> i), z + ATAN[i]
        else:
            x, y, z = x - (y >> i), y + (x >> i), z - ATAN[i]
        z = wrap24(z)
    return z


# ============================================================================
# Carrier stages
# ============================================================================
HDR_LEN = {0: 420, 1: 595, 2: 945}
ALIAS_STEP = {0: 32897, 1: 16416, 2: 16416}
FIT = 1 << 20


def medium_pairs(symbols, start, mode):
    """Exact sum of r[n] conj(r[n - L]) over the extension pairs of the
    header that starts at symbol index start."""
    _, length, _ = CORES[mode]
    q_re = q_im = 0
    for p in range(length, HDR_LEN[mode]):
        a_re, a_im = symbols[start + p]
        b_re, b_im = symbols[start + p - length]
        q_re += a_re * b_re + a_im * b_im
        q_im += a_im * b_re - a_re * b_im
    return q_re, q_im


def normalize(q_re, q_im):
    while not (-FIT <= q_re < FIT and -FIT <= q_im < FIT):
        q_re >>= 1
        q_im >>= 1
    return q_re, q_im


def medium_step(angle, mode):
    return angle >> (9 if CORES[mode][1] == 255 else 10)


def segments(symbols, start, mode, bits):
    """Core sums H_0 .. H_3 of the header that starts at symbol index start."""
    core, length, _ = CORES[mode]
    width = 64 if length == 255 else 128
    out = [[0, 0] for _ in range(4)]
    for i in range(length):
        re, im = symbols[start + core + i]
        sign = -1 if bits[core + i] else 1
        out[i // width][0] += sign * (re + im)
        out[i // width][1] += sign * (im - re)
    return [tuple(h) for h in out]


def candidates(segs):
    """G_k for k = +1, 0, -1 (in this order)."""
    (a, b), (c, d), (e, f), (g, h) = segs
    plus = (a + d - e - h, b - c - f + g)
    zero = (a + c + e + g, b + d + f + h)
    minus = (a - d - e + h, b + c - f - g)
    return [plus, zero, minus]


def alias_choice(segs):
    """Alias k (+1, 0 or -1) and the three magnitude estimates."""
    mags = [magnitude(re, im) for re, im in candidates(segs)]
    if mags[0] > mags[1] and mags[0] >= mags[2]:
        return 1, mags
    if mags[2] > mags[1] and mags[2] > mags[0]:
        return -1, mags
    return 0, mags


def header_phase(segs):
    return cordic_angle(*candidates(segs)[1])


CARRIER_LOCK_LIMIT = 2 ** 20


def fine_update(theta, theta_prev, integ, kp_shift, ki_shift, locked=False):
    """NCO step, new integrator, delta and new carrier lock of one fine
    update. The step is None when a locked loop skips the update."""
    delta = wrap24(theta - theta_prev)
    inside = -CARRIER_LOCK_LIMIT < delta < CARRIER_LOCK_LIMIT
    if locked and not inside:
        return None, integ, delta, False
    integ = max(-(2 ** 31 - 1), min(2 ** 31 - 1, integ + delta))
    prop = delta >> (9 + kp_shift)
    part = wrap24(integ >> (9 + ki_shift))
    return prop + part, integ, delta, inside
