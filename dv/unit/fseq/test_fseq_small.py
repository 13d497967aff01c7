# ============================================================================
# test_fseq_small.py : frame sequencer of the small build
# ============================================================================

import cocotb

from test_fseq import LISTS, Bench, checker_failures, expected_log


@cocotb.test()
async def single_carrier_setting(dut):
    """The small build has no single-carrier lists: a single-carrier setting
    runs the multi-carrier list of the same iteration count."""
    assert int(dut.SMALL.value) == 1
    bench = Bench(dut, 31)
    await bench.start()
    for iterations in (1, 2):
        log = await bench.frame(True, iterations == 2)
        dut._log.info("small build, single-carrier setting, %d iteration(s): %d steps and jobs",
                      iterations, len(log))
        assert log == expected_log(LISTS[("multi", iterations)]), log
    assert not bench.errors, bench.errors[:5]
    assert checker_failures(dut) == 0, "bound checker assertion failed"
