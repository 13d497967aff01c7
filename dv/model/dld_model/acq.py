# ============================================================================
# acq.py : header correlator, threshold and angle of acquisition
# ============================================================================
"""Bit-exact to the acquisition specification, sections 4 and 5.2. One
symbol in, one correlation result out."""

# Header mode: (core offset c, core length L, frame length F)
CORES = {
    0: (82, 255, 4200),
    1: (0, 511, 4375),
    2: (217, 511, 4725),
}
WINDOW = 512
WARM = 511


def sat12(value):
    return max(-2048, min(2047, value))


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
        d_re = sat12((re * p_re + im * p_im + 1024) >> 11)
        d_im = sat12((im * p_re - re * p_im + 1024) >> 11)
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
