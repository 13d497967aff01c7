# ============================================================================
# test_tdi_small.py : time deinterleaver of the small build at M = 240
# ============================================================================

import cocotb
from test_tdi import Bench, cycles, ref

# Simulated-time watchdog per test, about ten times the longest test
WATCHDOG_MS = 15


@cocotb.test(timeout_time=WATCHDOG_MS, timeout_unit="ms")
async def order_m240_generated(dut):
    """M = 240 with a 250-cycle latency and DRAM stalls, stream made in the harness.

    The harness drives the interleaved numbered stream and checks that the
    outputs are the numbers in order, so Python stays off the per-cycle path
    except for the DRAM model."""
    bench = Bench(dut, 15)
    bench.idle_inputs()
    await bench.reset()
    m = 240
    bench.configure(latency=250)
    bench.pause_ram(0.1)
    total = 172 * ref.FRAME_LEN
    want = total - ref.delay(m)
    dut.gen_m.value = m
    dut.gen_total.value = total
    dut.gen_enable.value = 1
    waited = 0
    while int(dut.chk_count.value) < want:
        assert waited < 4 * total, f"{int(dut.chk_count.value)} of {want} outputs"
        await cycles(dut, 10_000)
        waited += 10_000
    await cycles(dut, 2_000)
    assert int(dut.gen_sent.value) == total
    assert int(dut.chk_count.value) == want
    assert int(dut.chk_errors.value) == 0, f"{int(dut.chk_errors.value)} outputs out of order"
    assert int(dut.status_filled.value) == 1
    bench.checker_clean()
