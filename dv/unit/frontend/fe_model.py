# ============================================================================
# fe_model.py : front end datapath reference model
# ============================================================================

import math


def sat12(value):
    return max(-2048, min(2047, value))


def agc(samples, target, shift):
    acc = 65536
    out = []
    for i, q in samples:
        gain = acc >> 8
        yi = sat12((i * gain + 128) >> 8)
        yq = sat12((q * gain + 128) >> 8)
        ai, aq = abs(yi), abs(yq)
        mag = max(ai, aq) + (min(ai, aq) >> 1)
        step = ((target - mag) * 256) >> shift
        acc = max(0, min((1 << 20) - 1, acc + step))
        out.append((yi, yq))
    return out


def _farrow_rail(a, b, c, d, mu):
    t1 = -2 * a - 3 * b + 6 * c - d
    t2 = 3 * a - 6 * b + 3 * c
    t3 = -a + 3 * b - 3 * c + d
    p3 = (t3 * mu) >> 12
    p2 = ((t2 + p3) * mu) >> 12
    p1 = ((t1 + p2) * mu) >> 12
    return sat12(b + ((p1 * 2731) >> 14))


def farrow(samples, timing_step):
    taps = [(0, 0)] * 4
    offset = 1 << 24
    on_time = 1
    out = []
    for x in samples:
        taps = [x] + taps[:3]
        offset -= 1 << 24
        if offset < (1 << 24):
            mu = offset >> 12
            offset += (1 << 25) + timing_step
            d, c, b, a = taps
            y = (_farrow_rail(a[0], b[0], c[0], d[0], mu), _farrow_rail(a[1], b[1], c[1], d[1], mu))
            out.append((y, on_time))
            on_time ^= 1
    return out


SIN_TABLE = [round(2047 * math.sin(2 * math.pi * (i + 0.5) / 1024)) for i in range(256)]


def trig(phase):
    quadrant = (phase >> 22) & 3
    i = (phase >> 14) & 0xFF
    direct, mirror = SIN_TABLE[i], SIN_TABLE[255 - i]
    return {
        0: (direct, mirror),
        1: (mirror, -direct),
        2: (-direct, -mirror),
        3: (-mirror, direct),
    }[quadrant]


def nco(samples, freq, phase=0):
    out = []
    for (xi, xq), on_time in samples:
        s, c = trig(phase)
        yi = sat12((xi * c + xq * s + 1024) >> 11)
        yq = sat12((xq * c - xi * s + 1024) >> 11)
        out.append(((yi, yq), on_time))
        phase = (phase + freq) & 0xFFFFFF
    return out


def rrc(samples, coefs, taps):
    half = min(64, taps // 2)
    line = [(0, 0)] * 129
    out = []
    for x, on_time in samples:
        line = [x] + line[:-1]
        y = []
        for rail in range(2):
            acc = coefs[0] * line[64][rail]
            for n in range(1, half + 1):
                acc += coefs[n] * (line[64 - n][rail] + line[64 + n][rail])
            y.append(sat12((acc + (1 << 14)) >> 15))
        out.append((tuple(y), on_time))
    return out


def frontend(samples, target, shift, timing_step, freq, coefs, taps):
    """Outputs ((I, Q), on_time) for an input list of (I, Q)."""
    return rrc(nco(farrow(agc(samples, target, shift), timing_step), freq), coefs, taps)


def rrc_coefs(taps, scale=0.45):
    """Root-raised-cosine at 2 samples per symbol, roll-off 0.05, c[0] first."""
    beta = 0.05
    out = []
    for n in range(taps // 2 + 1):
        t = n / 2.0
        if n == 0:
            h = 1 - beta + 4 * beta / math.pi
        elif abs(abs(4 * beta * t) - 1) < 1e-9:
            h = beta / math.sqrt(2) * ((1 + 2 / math.pi) * math.sin(math.pi / (4 * beta))
                                       + (1 - 2 / math.pi) * math.cos(math.pi / (4 * beta)))
        else:
            h = (math.sin(math.pi * t * (1 - beta)) + 4 * beta * t * math.cos(math.pi * t * (1 + beta))) / (
                math.pi * t * (1 - (4 * beta * t) ** 2))
        out.append(round(scale * h * 32767))
    return out + [0] * (65 - len(out))
