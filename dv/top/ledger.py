# ============================================================================
# ledger.py : sent packets against delivered and counted packets
# ============================================================================

import dataclasses

from cocotb.triggers import RisingEdge

import replay
from dld_model import ctrl, tx

# Counters of the interface specification whose every event is one sent
# packet that does not reach the port
PACKET_LOSSES = ("TS_DROP", "PKT_DISCARD")
LEDGER_COUNTERS = ("PKT", "PKT_ERR") + PACKET_LOSSES

# The harness raises its packet strobe a few cycles after the counter's
# event, the take of byte 187
STROBE_LAG = 4

# A grid slip of half a packet or more moves the search count by one
HALF_PACKET = 94


@dataclasses.dataclass
class Segment:
    """Packets delivered from first_cycle up to last_cycle, and the counters
    read at its end as (value, cycle before the read, cycle after it). Every
    counter is zero at first_cycle, which is a reset. events are core cycles
    of a stop or reset inside it, besides the discontinuities found in the
    decoder output."""
    first_cycle: int
    last_cycle: int
    counts: dict
    events: list = dataclasses.field(default_factory=list)
    slips: list = dataclasses.field(default_factory=list)


async def read_counts(bench):
    """The ledger's counters, each with the core cycles around its read."""
    dut = bench.dut
    counts = {}
    for name in LEDGER_COUNTERS:
        await RisingEdge(dut.clk)
        before = int(dut.core_cycles.value)
        value = await bench.apb.read(ctrl.counter_offset(name))
        counts[name] = (value, before, int(dut.core_cycles.value))
    return counts


def mark_reset(bench, counts):
    """Closes the ledger's open segment at a core reset, with the counters
    read just before it. The next segment starts at the reset."""
    now = int(bench.dut.core_cycles.value)
    marks = bench.__dict__.setdefault("ledger_marks", [])
    marks.append((now, counts))


def mark_event(bench):
    """A stop or another loss that the decoder output does not show."""
    bench.__dict__.setdefault("ledger_events", []).append(int(bench.dut.core_cycles.value))


def mark_slip(bench, inserted):
    """A slip of the packet grid in the sent stream, in bytes inserted, or
    lost when negative. Every segment of the stream takes its slack."""
    bench.__dict__.setdefault("ledger_slips", []).append(inserted)


def segments_of(bench, counts, last_cycle):
    """The stream split at every core reset that mark_reset closed."""
    bounds = [bench.start_cycles] + [cycle for cycle, _ in getattr(bench, "ledger_marks", [])]
    ends = bounds[1:] + [last_cycle]
    reads = [marked for _, marked in getattr(bench, "ledger_marks", [])] + [counts]
    events = getattr(bench, "ledger_events", [])
    slips = getattr(bench, "ledger_slips", [])
    return [Segment(first, last, read, [e for e in events if first <= e < last], list(slips))
            for first, last, read in zip(bounds, ends, reads)]


def slip_slack(slips):
    """The least and the most by which the packets counted lost may exceed
    those missing, for one loss of TS sync at each grid slip. The search
    counts one more from half a packet inserted and one less past half a
    packet lost, and the packets freed at the end of a codeword can add one
    more where bytes were inserted or one less where they were lost."""
    low = high = 0
    for inserted in slips:
        if inserted % tx.TS_LEN == 0:
            continue
        if inserted > 0:
            search = int(inserted % tx.TS_LEN >= HALF_PACKET)
            low, high = low + search, high + search + 1
        else:
            search = -int(-inserted % tx.TS_LEN > HALF_PACKET)
            low, high = low + search - 1, high + search
    return low, high


# ============================================================================
# Accounting
# ============================================================================
def discontinuities(first_cycle, last_cycle):
    """Core cycles of the decoder output codewords that carry a discontinuity."""
    return [cycle for cycle, value in replay.read_record("ldpc_outer", first_cycle, last_cycle)
            if replay.fields(value, replay.LDPC_OUTER)["cw_start"]
            and replay.fields(value, replay.LDPC_OUTER)["disc"]]


def walk(monitor, first_cycle, last_cycle):
    """The packets delivered in a segment against the sent sequence. From the
    first delivered packet that was sent, a packet that was sent takes its
    own place and any other flagged packet the next place. Returns the
    delivered and flagged counts, the sent span, the gaps as (core cycle of
    the packet after the gap, packets missing) and the packets that arrive
    behind their place. The span is the first and the next sent index and
    the core cycle of the first sent packet."""
    delivered = flagged = 0
    first = position = first_seen = None
    gaps, behind = [], []
    for (data, error), cycle in zip(monitor.seen, monitor.cycles):
        if not first_cycle <= cycle < last_cycle:
            continue
        delivered += 1
        flagged += bool(error)
        index = monitor.lookup.get(data)
        if position is None:
            if index is not None:
                first, first_seen = index, cycle
                position = index + 1
            continue
        if index is None:
            position += 1
        elif index >= position:
            if index > position:
                gaps.append((cycle, index - position))
            position = index + 1
        else:
            behind.append((cycle, index))
    span = (first, position, first_seen) if first is not None else None
    return delivered, flagged, span, gaps, behind


def check_segment(segment, monitor, label=""):
    """Failures of one segment, and a line for the log."""
    failures = []
    delivered, flagged, span, gaps, behind = walk(monitor, segment.first_cycle,
                                                  segment.last_cycle)
    counts = segment.counts

    # Packets counted against packets seen, allowing for a packet that
    # completes while its counter is read
    inside = [(cycle, error) for (_, error), cycle in zip(monitor.seen, monitor.cycles)
              if segment.first_cycle <= cycle < segment.last_cycle]
    for name, flagged_only in (("PKT", False), ("PKT_ERR", True)):
        value, before, after = counts[name]
        picked = [cycle for cycle, error in inside if error or not flagged_only]
        low = sum(1 for cycle in picked if cycle < before)
        high = sum(1 for cycle in picked if cycle <= after + STROBE_LAG)
        if not low <= value <= high:
            what = "delivered flagged" if flagged_only else "delivered"
            failures.append(f"{label}CNT_{name} reads {value}, {low} packets {what}"
                            + (f" to {high}" if high != low else ""))

    if span is None:
        return failures, f"{label}{delivered} packets, none of them sent"

    # Each discontinuity or stop takes the first gap that ends after it
    events = sorted(segment.events + [cycle for cycle in discontinuities(segment.first_cycle,
                                                                         segment.last_cycle)])
    events = [cycle for cycle in events if cycle > span[2] or cycle in segment.events]
    taken = set()
    for event in events:
        after = next((n for n, (cycle, _) in enumerate(gaps) if cycle > event), None)
        if after is not None:
            taken.add(after)
    free = sum(count for n, (_, count) in enumerate(gaps) if n not in taken)
    excused = sum(count for n, (_, count) in enumerate(gaps) if n in taken)
    losses = {name: counts[name][0] for name in PACKET_LOSSES}
    counted = sum(losses.values())
    listed = ", ".join(f"CNT_{name} {value}" for name, value in losses.items())

    if behind:
        cycle, index = behind[0]
        failures.append(f"{label}{len(behind)} packets behind their place, the first sent "
                        f"packet {index} at cycle {cycle}")
    low, high = slip_slack(segment.slips)
    if not events:
        if not low <= counted - free <= high:
            slack = f", {low} to {high} more allowed for the grid slips" if segment.slips else ""
            failures.append(f"{label}{free} of the sent packets {span[0]} to {span[1] - 1} "
                            f"missing, {counted} counted ({listed}{slack})")
    else:
        # A discontinuity or stop loses packets that no counter gives, and
        # may take one PKT_DISCARD of its own
        allowed = (losses["TS_DROP"] + max(0, losses["PKT_DISCARD"] - len(events))
                   - min(low, 0))
        if free > allowed:
            failures.append(f"{label}{free} sent packets missing away from the {len(events)} "
                            f"discontinuities and stops, at most {allowed} counted ({listed})")
    line = (f"{label}sent {span[0]} to {span[1] - 1}, {delivered} delivered ({flagged} "
            f"flagged), gaps {[count for _, count in gaps]}, {excused} missing at "
            f"{len(events)} discontinuities or stops, {free} elsewhere, {listed}")
    return failures, line


def check_losses(log, monitor, segments):
    """Every segment of a stream: sent packets equal delivered packets plus
    counted losses. Returns a list of failures."""
    failures = []
    for n, segment in enumerate(segments):
        label = f"ledger, segment {n}: " if len(segments) > 1 else "ledger: "
        found, line = check_segment(segment, monitor, label)
        log.info(line)
        failures += found
    return failures


async def check_stream(bench, monitor):
    """Reads the counters at the end of a stream and checks every segment."""
    counts = await read_counts(bench)
    last = int(bench.dut.core_cycles.value) + 1
    return check_losses(bench.dut._log, monitor, segments_of(bench, counts, last))
