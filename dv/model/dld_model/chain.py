# ============================================================================
# chain.py : fixed-point receiver model from frame ring to equalized symbols
# ============================================================================
"""Frame processing of the multi-carrier and single-carrier job lists with
one or two iterations: channel estimator, CIR transform, H read, header removal, body
transform and the equalizer in the frequency deinterleaver's order. Frame
timing is given, so the front end and acquisition are not part of it."""

import dataclasses

import numpy as np

from . import chest, eq, hdrrm, tables, xform


@dataclasses.dataclass
class FrameResult:
    symbols: list          # (re, im, csi) per body symbol, deinterleaved
    si_pattern: object
    taps: list
    noise_var: int
    cfr_exp: int
    body_exp: int


@dataclasses.dataclass
class ChainConfig:
    thresh_factor: int = 56
    iir_shift: int = 2
    track_enable: int = 1
    si_thresh: int = 0x1000
    two_iter: int = 0
    qam: int = tables.QAM_16
    tdi_m: int = 240
    auto_mode: int = 1
    carrier: int = 0
    si_m_confirm: int = 2


class FrameChain:

    def __init__(self, hdr_mode, config=None, test_m=(1, 2)):
        self.hdr_mode = hdr_mode
        self.length = tables.HDR_LEN[hdr_mode]
        self.config = config or ChainConfig()
        self.estimator = chest.ChannelEstimator()
        self.perm = tables.permutation()
        self.patterns = [sum(int(b) << i for i, b in enumerate(p)) for p in tables.si_patterns()]
        self.valid = eq.map_valid(tables.si_table(test_m)[256:320])
        self.mode_map = tables.mode_map(test_m)
        self.history = eq.ModeHistory()
        self.mode = eq.FrameMode(self.config.si_m_confirm)
        self.active = None
        self.decisions = hdrrm.DecisionBuffer()
        self.h = [(0, 0)] * tables.BODY_LEN
        self.e_h = 0
        self.iteration_taps = []
        self.window = None
        self.sc_csi = None

    def frame(self, samples, hdr_start, frame_num, frame_mode=None):
        """samples: integer (re, im) array of the stream at one sample per
        symbol. Header k starts at hdr_start. frame_mode, a dict of carrier,
        two_iter, qam, rate and tdi_m, is the mode tagged on the frame and
        replaces those fields of the configuration for this frame only."""
        cfg = self.config
        if frame_mode is not None:
            cfg = dataclasses.replace(cfg, carrier=frame_mode["carrier"],
                                      two_iter=frame_mode["two_iter"], qam=frame_mode["qam"],
                                      tdi_m=frame_mode["tdi_m"])

        def ring(m):
            return int(samples[hdr_start + m][0]), int(samples[hdr_start + m][1])

        body_start = hdr_start + self.length
        next_start = body_start + 3780
        body = [(int(samples[body_start + n][0]), int(samples[body_start + n][1]))
                for n in range(3780)]
        following = [(int(samples[next_start + n][0]), int(samples[next_start + n][1]))
                     for n in range(self.length)]

        step = self.estimator.correlate(ring, self.hdr_mode, frame_num, cfg.thresh_factor,
                                        cfg.iir_shift, cfg.track_enable,
                                        provisional=bool(cfg.two_iter))
        self.iteration_taps = [step.taps]

        if cfg.two_iter:
            # Iteration 1 with the H of the previous frame
            phase = self.estimator.phase
            words = hdrrm.body_words(body, following, step.taps, self.hdr_mode, phase=phase)
            spectrum, body_exp = xform.engine_job(words, hdrrm.LOAD_EXP)
            spectrum = [tuple(map(int, w)) for w in spectrum]
            qam = cfg.qam
            if cfg.auto_mode and self.history.entries:
                qam = eq.slice_constellations(self.history, frame_num, self.active[1], cfg.qam)
            if cfg.carrier:
                # Single carrier: multiply by W, inverse, then each symbol sliced
                # in the constellation of its own frame
                weighted, weighted_exp = eq.rmw_mul_w(spectrum, body_exp, self.h, self.e_h,
                                                      step.noise_var)
                time, time_exp = xform.engine_job(weighted, weighted_exp, inverse=True)
                decided, decided_exp = eq.rmw_slice_time([tuple(map(int, w)) for w in time],
                                                         time_exp, qam)
            else:
                # Each data carrier sliced in the constellation of its own frame
                sliced, slice_exp = eq.rmw_slice(spectrum, body_exp, self.h, self.e_h,
                                                 step.noise_var, self.perm, qam)
                decided, decided_exp = xform.engine_job(sliced, slice_exp, inverse=True)
            self.decisions.read([tuple(map(int, w)) for w in decided], decided_exp,
                                self.hdr_mode, frame_num)

            # Data echo of the decision window, then the cleaned window
            window = self.decisions.window(self.hdr_mode, frame_num, phase)
            self.window = window
            spectrum, window_exp = xform.engine_job(window, hdrrm.WIN_EXP)
            product, product_exp = eq.rmw_mul_h([tuple(map(int, w)) for w in spectrum],
                                                window_exp, self.h, self.e_h)
            echo, echo_exp = xform.engine_job(product, product_exp, inverse=True)
            cleaned = hdrrm.echo_read([tuple(map(int, w)) for w in echo], echo_exp, ring,
                                      self.hdr_mode)
            step = self.estimator.correlate_window(cleaned, self.hdr_mode, frame_num,
                                                   cfg.thresh_factor, cfg.iir_shift,
                                                   cfg.track_enable)
            self.iteration_taps.append(step.taps)

        # CFR and H store
        cir = self.estimator.cir_words()
        cfr, cfr_exp = xform.engine_job(cir, -3)
        carriers = xform.output_location(np.arange(3780))
        h, store_shift = eq.h_store([(int(cfr[a][0]), int(cfr[a][1])) for a in carriers])
        e_h = cfr_exp + store_shift
        self.h, self.e_h = h, e_h

        # Body through header removal and the engine
        words = hdrrm.body_words(body, following, step.taps, self.hdr_mode)
        spectrum, body_exp = xform.engine_job(words, hdrrm.LOAD_EXP)

        if cfg.carrier:
            # Multiply by W, inverse, then the symbols in time order
            spectrum = [tuple(map(int, w)) for w in spectrum]
            weighted, weighted_exp = eq.rmw_mul_w(spectrum, body_exp, h, e_h, step.noise_var)
            csi = eq.sc_csi(h, e_h, step.noise_var)
            time, time_exp = xform.engine_job(weighted, weighted_exp, inverse=True)
            symbols = eq.ScFrame([tuple(map(int, w)) for w in time], time_exp, csi).syms
            self.sc_csi = csi
        else:
            # Equalizer in deinterleaved order
            n_m = eq.noise_mantissa(step.noise_var, e_h)
            symbols = []
            for j in range(3780):
                k = int(self.perm[j])
                location = int(xform.output_location(k))
                y = (int(spectrum[location][0]), int(spectrum[location][1]))
                symbols.append(eq.equalize(y, h[k], n_m, body_exp, e_h))
        found, best = eq.si_decide([(re, im) for re, im, _ in symbols[:36]], self.patterns,
                                   self.valid, cfg.si_thresh)
        si = best if found else None
        self.decide(si, frame_num, cfg)
        return FrameResult(symbols, si, step.taps, step.noise_var, cfr_exp, body_exp)

    def decide(self, si, frame_num, cfg=None):
        """Active mode and constellation history after the SI of a frame. A
        frame without SI keeps the active mode, or takes the mode register
        before any frame had one. A new M waits for its confirmation."""
        cfg = cfg or self.config
        si_mode = self.mode_map[si] if si is not None else None
        qam, _, m = self.mode.decide(si_mode, cfg.auto_mode, (cfg.qam, None, cfg.tdi_m))
        self.active = (qam, m)
        self.history.decide(frame_num, qam)

    def lost(self):
        """A lost frame: no SI decision, and a run of M confirmations ends."""
        self.mode.lost()
