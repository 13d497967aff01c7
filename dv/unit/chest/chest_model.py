# ============================================================================
# chest_model.py : fixed-point model of the correlation step
# ============================================================================

import numpy as np

import dtmb_frame as fr

HDR_POST = {0: 83, 1: 0, 2: 217}
RECIP_MEAN = {0: 2497, 1: 1762, 2: 1110}
RECIP_TAP = {0: 1248, 1: 881, 2: 555}
RECIP_NOISE = {0: 395, 1: 0, 2: 151}
MAX_TAPS = 128


def clamp(value, limit):
    return max(-limit, min(limit, value))


def mag(re, im):
    return abs(re) + abs(im)


def norm(value, mode):
    return clamp((value * RECIP_TAP[mode] + (1 << 15)) >> 16, 65535)


def log2_q8(value):
    """log2 in 8.8 format with a linear mantissa."""
    msb = value.bit_length() - 1
    return msb * 256 + (((value << (39 - msb)) >> 31) & 0xFF)


def snr_db_q8(taps, noise_var):
    power = sum(re * re + im * im for _, re, im in taps)
    if power == 0:
        return 0
    if noise_var == 0:
        return 0xFFFF
    product = (log2_q8(power) - 5 * 256 - log2_q8(noise_var)) * 771
    if product < 0:
        return 0
    return min(0xFFFF, product >> 8)


class ChestModel:
    """Bit-exact correlation step, written from the unit specification."""

    def __init__(self):
        self.history = {}          # lag -> (re, im, frame number)
        self.noise_var = 0
        self.snr = 0

    def corr_step(self, frame, frame_num, thresh_factor, iir_shift, track_enable):
        mode = frame.mode
        length = fr.HDR_LEN[mode]
        b = 1 - 2 * fr.header_bits(mode)
        offsets = (frame.hdr_base + np.arange(2 * length)) % fr.RING_SIZE
        r_re = frame.ring_re[offsets]
        r_im = frame.ring_im[offsets]

        # Autocorrelation and correlation
        acorr = [int(np.dot(b[: length - d], b[d:])) for d in range(length)]
        q = [(int(np.dot(r_re[l:l + length], b)), int(np.dot(r_im[l:l + length], b)))
             for l in range(length)]

        # Noise from the extensions
        post = HDR_POST[mode]
        if post:
            pre, core = fr.HDR_PRE[mode], fr.HDR_CORE[mode]
            energy = 0
            for i in range(post):
                first = (r_re[pre + i], r_im[pre + i])
                second = (r_re[pre + core + i], r_im[pre + core + i])
                d_re = clamp(int(second[0] - first[0]), 2047)
                d_im = clamp(int(second[1] - first[1]), 2047)
                energy += d_re * d_re + d_im * d_im
            self.noise_var = min(65535, (energy * RECIP_NOISE[mode]) >> 16)

        # Threshold and candidate scan
        total = sum(mag(*v) for v in q)
        mean = (total * RECIP_MEAN[mode]) >> 20
        thresh = max(1, (mean * thresh_factor) >> 4)
        overflows = 0
        while True:
            cands = [[l, list(q[l])] for l in range(length) if mag(*q[l]) >= thresh]
            if len(cands) <= MAX_TAPS:
                break
            overflows += 1
            if not thresh >> 27 & 1:
                thresh <<= 1

        # Successive cancellation
        picked = [False] * len(cands)
        pick = None
        coef = None
        while True:
            best = None
            best_mag = -1
            for i, (lag, res) in enumerate(cands):
                if pick is not None and i != pick:
                    a = acorr[abs(lag - cands[pick][0])]
                    for c in range(2):
                        res[c] = clamp(res[c] - ((coef[c] * a + 4) >> 3), (1 << 23) - 1)
                m = mag(*res)
                if not picked[i] and m >= thresh and m > best_mag:
                    best, best_mag = i, m
            if best is None:
                break
            picked[best] = True
            pick = best
            coef = [norm(v, mode) for v in cands[best][1]]

        # Tap values and tracking
        taps = []
        for i, (lag, res) in enumerate(cands):
            if not picked[i]:
                continue
            a_re, a_im = norm(res[0], mode), norm(res[1], mode)
            new = (clamp((a_re + a_im) >> 1, 32767), clamp((a_im - a_re) >> 1, 32767))
            old = self.history.get(lag)
            if track_enable and old is not None and old[2] == (frame_num - 1) & 0xFFFF:
                out = tuple(o + ((n - o) >> iir_shift) for o, n in zip(old[:2], new))
            else:
                out = new
            self.history[lag] = (out[0], out[1], frame_num)
            taps.append((lag, out[0], out[1]))
        self.snr = snr_db_q8(taps, self.noise_var)
        return taps, overflows
