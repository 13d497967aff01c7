# ============================================================================
# ctrl.py : register map and configuration bus
# ============================================================================
"""Register offsets, field masks and reset values as the register map gives
them, and the field order of the configuration bus as the shared package
declares it."""

# name: (byte offset, writable mask large, writable mask small, reset large)
RW = {
    "CTRL":        (0x008, 0x0000_0003, 0x0000_0003, 0x0000_0002),
    "MODE":        (0x00C, 0x03FF_137F, 0x0000_137E, 0x00F0_0122),
    "FE_AGC":      (0x024, 0x0000_FFFF, 0x0000_FFFF, 0x0000_E200),
    "FE_RRC":      (0x028, 0x0000_00FF, 0x0000_00FF, 0x0000_0081),
    "ACQ_SEARCH":  (0x02C, 0xFFFF_FFFF, 0xFFFF_FFFF, 0xC143_4000),
    "ACQ_CARRIER": (0x030, 0x0000_00FF, 0x0000_00FF, 0x0000_0084),
    "ACQ_TIMING":  (0x034, 0x0000_00FF, 0x0000_00FF, 0x0000_00A6),
    "CHEST":       (0x038, 0x0000_1FFF, 0x0000_1FFF, 0x0000_0338),
    "EQ":          (0x03C, 0x0003_FFFF, 0x0003_FFFF, 0x0002_0100),
    "TDI_BASE":    (0x040, 0xFFFF_F000, 0xFFFF_F000, 0x0000_0000),
    "TDI_ERR":     (0x044, 0x00FF_FFFF, 0x00FF_FFFF, 0x0033_0400),
    "DEMAP":       (0x048, 0x0000_000F, 0x0000_0000, 0x0000_0004),
    "LDPC":        (0x04C, 0x00FF_133F, 0x00FF_133F, 0x0068_110F),
    "OUTER":       (0x050, 0x0000_0773, 0x0000_0773, 0x0000_0331),
    "IRQ_ENABLE":  (0x01C, 0x01FF_FFFF, 0x01FF_FFFF, 0x0000_0000),
}

ID = 0x000
BUILD = 0x004
MODE_ACTIVE = 0x010
STATUS = 0x014
IRQ_STATUS = 0x018
RX_MODE = 0x020
SNR = 0x054
NOISE = 0x058
MER = 0x05C
AGC_GAIN = 0x060
CARRIER_FREQ = 0x064
LDPC_ITER = 0x068
LDPC_ITER_ACC = 0x06C
CNT_BASE = 0x080
ID_VALUE = 0x444C_4430
VERSION = 0x0100

COUNTERS = ["CW", "CW_FAIL", "PKT", "PKT_ERR", "FIFO_OVF", "RING_OVR", "FRAME_LOST",
            "SYNC_LOST", "SI_FAIL", "AXI_WR_ERR", "AXI_RD_ERR", "AXI_TIMEOUT",
            "TDI_RESTART", "CW_DROP", "RT_ABORT", "BCH_FAIL", "PKT_DISCARD", "TS_DROP",
            "APB_ERR", "RELOCK"]
WIDE = {"CW", "CW_FAIL", "PKT", "PKT_ERR"}

IRQ = ["FIFO_OVF", "SAMPLE_GAP", "RING_OVR", "FRAME_LOST", "SYNC_LOST", "SYNC_FOUND",
       "TAP_OVF", "SI_FAIL", "AXI_WR_ERR", "AXI_RD_ERR", "AXI_TIMEOUT", "TDI_RESTART",
       "MODEQ_OVF", "CW_DROP", "PHASE_SWITCH", "CW_FAIL", "RT_ABORT", "BCH_FAIL",
       "PKT_ERR", "PKT_DISCARD", "TS_DROP", "TS_SYNC_LOST", "LOCK_CHANGE", "TDI_HUNG",
       "LDPC_TBL"]

# Event port, field name, bit in that port; the IRQ and counter each drives
EVENTS = {
    "FIFO_OVF":     ("fe_ctrl_evt", 1),
    "SAMPLE_GAP":   ("fe_ctrl_evt", 0),
    "RING_OVR":     ("acq_ctrl_evt", 3),
    "FRAME_LOST":   ("acq_ctrl_evt", 2),
    "SYNC_LOST":    ("acq_ctrl_evt", 1),
    "SYNC_FOUND":   ("acq_ctrl_evt", 0),
    "TAP_OVF":      ("chest_ctrl_evt", 0),
    "SI_FAIL":      ("eq_ctrl_evt", 2),
    "AXI_WR_ERR":   ("tdi_ctrl_evt", 4),
    "AXI_RD_ERR":   ("tdi_ctrl_evt", 3),
    "AXI_TIMEOUT":  ("tdi_ctrl_evt", 2),
    "TDI_RESTART":  ("tdi_ctrl_evt", 1),
    "MODEQ_OVF":    ("tdi_ctrl_evt", 0),
    "TDI_HUNG":     ("tdi_ctrl_evt", 5),
    "LDPC_TBL":     ("ldpc_ctrl_evt", 9),
    "CW_DROP":      ("demap_ctrl_evt", 1),
    "PHASE_SWITCH": ("demap_ctrl_evt", 0),
    "CW":           ("ldpc_ctrl_evt", 8),
    "CW_FAIL":      ("ldpc_ctrl_evt", 7),
    "RT_ABORT":     ("ldpc_ctrl_evt", 6),
    "BCH_FAIL":     ("outer_ctrl_evt", 6),
    "PKT":          ("outer_ctrl_evt", 4),
    "PKT_ERR":      ("outer_ctrl_evt", 3),
    "PKT_DISCARD":  ("outer_ctrl_evt", 2),
    "TS_DROP":      ("outer_ctrl_evt", 1),
    "TS_SYNC_LOST": ("outer_ctrl_evt", 0),
}

# Table regions: owner port and size in words (large build)
REGIONS = {
    1: ("acq_ctrl_tbl_rdata", 192),
    2: ("fe_ctrl_tbl_rdata", 65),
    3: ("eq_ctrl_tbl_rdata", 320),
    4: ("fdi_ctrl_tbl_rdata", 1024),
    5: ("fdi_ctrl_tbl_rdata", 1024),
    6: ("fdi_ctrl_tbl_rdata", 1024),
    7: ("fdi_ctrl_tbl_rdata", 708),
    8: ("demap_ctrl_tbl_rdata", 256),
    9: ("ldpc_ctrl_tbl_rdata", 1024),
    10: ("ldpc_ctrl_tbl_rdata", 512),
    11: ("outer_ctrl_tbl_rdata", 4),
}

# Configuration bus, fields from the most significant end
CFG_FIELDS = [
    ("rx_enable", 1), ("auto_mode", 1), ("hdr_auto", 1), ("hdr_forced", 2), ("two_iter", 1),
    ("carrier", 1), ("qam", 3), ("rate", 2), ("tdi_m", 10),
    ("agc_target", 12), ("agc_shift", 4), ("rrc_taps", 8),
    ("search_thresh", 16), ("confirm_frames", 4), ("loss_frames", 4), ("carrier_kp_shift", 4),
    ("carrier_ki_shift", 4), ("medium_avg_frames", 4), ("timing_kp_shift", 4),
    ("timing_ki_shift", 4),
    ("thresh_factor", 8), ("iir_shift", 4), ("track_enable", 1),
    ("si_m_confirm", 2), ("si_thresh", 16),
    ("dram_base", 20), ("timeout", 16), ("wr_retries", 4), ("rd_retries", 4),
    ("phase_fail_count", 4),
    ("rt_budget", 8), ("max_iters", 6), ("offset", 2), ("rt_abort", 1),
    ("ts_confirm", 3), ("bch_t", 2), ("sync_flywheel", 3),
]


def decode_cfg(value):
    total = sum(w for _, w in CFG_FIELDS)
    out = {}
    pos = total
    for name, w in CFG_FIELDS:
        pos -= w
        out[name] = (value >> pos) & ((1 << w) - 1)
    return out


def bits(v, hi, lo):
    return (v >> lo) & ((1 << (hi - lo + 1)) - 1)


def expected_cfg(regs, active, small):
    """Configuration fields from register values, per the register map."""
    ctrl, mode = regs["CTRL"], active
    return {
        "rx_enable": bits(ctrl, 0, 0), "auto_mode": bits(ctrl, 1, 1),
        "hdr_auto": bits(mode, 1, 1), "hdr_forced": bits(mode, 3, 2),
        "two_iter": bits(mode, 12, 12), "carrier": bits(mode, 0, 0),
        "qam": bits(mode, 6, 4), "rate": bits(mode, 9, 8),
        "tdi_m": 240 if small else bits(mode, 25, 16),
        "agc_target": bits(regs["FE_AGC"], 11, 0), "agc_shift": bits(regs["FE_AGC"], 15, 12),
        "rrc_taps": bits(regs["FE_RRC"], 7, 0),
        "search_thresh": bits(regs["ACQ_SEARCH"], 15, 0),
        "confirm_frames": bits(regs["ACQ_SEARCH"], 19, 16),
        "loss_frames": bits(regs["ACQ_SEARCH"], 23, 20),
        "medium_avg_frames": bits(regs["ACQ_SEARCH"], 27, 24),
        "carrier_kp_shift": bits(regs["ACQ_CARRIER"], 3, 0),
        "carrier_ki_shift": bits(regs["ACQ_CARRIER"], 7, 4),
        "timing_kp_shift": bits(regs["ACQ_TIMING"], 3, 0),
        "timing_ki_shift": bits(regs["ACQ_TIMING"], 7, 4),
        "thresh_factor": bits(regs["CHEST"], 7, 0), "iir_shift": bits(regs["CHEST"], 11, 8),
        "track_enable": bits(regs["CHEST"], 12, 12),
        "si_thresh": bits(regs["EQ"], 15, 0), "si_m_confirm": bits(regs["EQ"], 17, 16),
        "dram_base": bits(regs["TDI_BASE"], 31, 12),
        "timeout": bits(regs["TDI_ERR"], 15, 0), "wr_retries": bits(regs["TDI_ERR"], 19, 16),
        "rd_retries": bits(regs["TDI_ERR"], 23, 20),
        "phase_fail_count": bits(regs["DEMAP"], 3, 0),
        "max_iters": bits(regs["LDPC"], 5, 0), "offset": bits(regs["LDPC"], 9, 8),
        "rt_abort": bits(regs["LDPC"], 12, 12), "rt_budget": bits(regs["LDPC"], 23, 16),
        "bch_t": bits(regs["OUTER"], 1, 0), "sync_flywheel": bits(regs["OUTER"], 6, 4),
        "ts_confirm": bits(regs["OUTER"], 10, 8),
    }


# ============================================================================
# Measurement registers
# ============================================================================
def log2_q8(value):
    """lg(x) = 256 m + f, m the index of the leading one and f the 8 bits
    below it."""
    m = value.bit_length() - 1
    return 256 * m + (((value << 8) >> m) & 0xFF)


def snr_db_q8(taps, noise_var):
    """SNR field of the channel estimator for the taps (pos, re, im) of one
    correlation step as sent, and its noise variance."""
    power = sum(re * re + im * im for _, re, im in taps)
    if power == 0:
        return 0
    if noise_var == 0:
        return 65535
    value = ((log2_q8(power) - 1280 - log2_q8(noise_var)) * 771) // 256
    return min(65535, max(0, value))


# ============================================================================
# Counters and interrupt causes
# ============================================================================
# Causes that share their event with a counter of the same name
COUNTED_CAUSES = [name for name in IRQ if name in COUNTERS]


def counter_offset(name):
    return CNT_BASE + 4 * COUNTERS.index(name)


def counter_max(name):
    return 0xFFFF_FFFF if name in WIDE else 0xFFFF


def counter_after(name, count, events):
    """A counter that starts at count and sees events more events stops at
    its maximum."""
    return min(count + events, counter_max(name))


def irq_bit(name):
    return 1 << IRQ.index(name)


class Interrupts:
    """IRQ_STATUS and IRQ_ENABLE as the register map gives them: sticky
    causes, W1C with the set winning, and irq the registered OR of both."""

    def __init__(self):
        self.status = 0
        self.enable = 0
        self.irq = 0

    def cycle(self, events=0, w1c=0, enable=None):
        """One core cycle: causes that fire, a W1C write and an IRQ_ENABLE
        write taking effect at its end. Returns irq during the cycle."""
        irq = self.irq
        self.irq = int(bool(self.status & self.enable))
        self.status = (self.status & ~w1c) | events
        if enable is not None:
            self.enable = enable & ((1 << len(IRQ)) - 1)
        return irq

    def settled_irq(self):
        return int(bool(self.status & self.enable))
