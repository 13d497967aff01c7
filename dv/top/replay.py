# ============================================================================
# replay.py : unit inputs recorded at the top level, replayed through models
# ============================================================================

import pathlib

from harness import build_dir
from dld_model import tdi


def fields(value, layout):
    """Split a packed value, layout listed from the most significant field."""
    total = sum(width for _, width in layout)
    out = {}
    for name, width in layout:
        total -= width
        out[name] = (value >> total) & ((1 << width) - 1)
    return out


MODE = [("carrier", 1), ("qam", 3), ("rate", 2), ("tdi_m", 10)]
EQ_TDI = [("sym", 32), ("frame_start", 1), ("frame_num", 16), ("mode", 16), ("disc", 1)]
TDI_DEMAP = [("sym", 32), ("frame_start", 1), ("mode", 16), ("disc", 1)]


def read_record(name, first_cycle=0, last_cycle=None):
    path = pathlib.Path(build_dir()) / f"{name}.txt"
    if not path.exists():
        raise FileNotFoundError(f"no record of stream {name}")
    items = []
    for line in path.read_text().split("\n"):
        if not line.strip():
            continue
        cycle, value = line.split()
        cycle = int(cycle)
        if cycle < first_cycle or (last_cycle is not None and cycle > last_cycle):
            continue
        items.append((cycle, int(value, 16)))
    return items


def check_tdi(first_cycle, last_cycle):
    """Every output of the deinterleaver against the fill model. Returns the
    number of outputs compared and a list of mismatches."""
    inputs = [fields(v, EQ_TDI) for _, v in read_record("fdi_tdi", first_cycle, last_cycle)]
    outputs = [fields(v, TDI_DEMAP) for _, v in read_record("tdi_demap", first_cycle, last_cycle)]
    start = next((n for n, item in enumerate(inputs) if item["frame_start"]), None)
    if start is None:
        return 0, ["no frame start reached the deinterleaver"]
    model = tdi.TdiModel(fields(inputs[start]["mode"], MODE))
    expected = []
    for item in inputs[start:]:
        out = model.push(item["sym"], fields(item["mode"], MODE))
        if out is not None:
            expected.append(out)
    errors = []
    for n, (got, want) in enumerate(zip(outputs, expected)):
        word, frame_start, mode, disc = want
        if (got["sym"], got["frame_start"], fields(got["mode"], MODE), got["disc"]) != (
                word, int(frame_start), mode, int(disc)):
            errors.append(f"output {n}: got {got}, expected word {word:#x} start {frame_start}"
                          f" mode {mode} disc {disc}")
            if len(errors) > 10:
                break
    if len(outputs) > len(expected):
        errors.append(f"{len(outputs) - len(expected)} outputs more than the model gives")
    return min(len(outputs), len(expected)), errors
