# Release probe over many seeds, outside CI

import cocotb

from env import cycles_ns
from test_release import PROBE_CYCLES, release_probe


@cocotb.test(timeout_time=cycles_ns(PROBE_CYCLES + 30_000), timeout_unit="ns")
@cocotb.parametrize(seed=list(range(100, 140)))
async def test_release_probe_seeds(dut, seed):
    """The release probe, one test per seed."""
    await release_probe(dut, seed)
