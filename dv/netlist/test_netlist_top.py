"""Top-level smoke test of bw_gnn"""

import sys
from pathlib import Path

import cocotb

sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "top"))

from env import Env, cycles_ns  # noqa: E402
from layers import gcn_int8  # noqa: E402

LAYER_CYCLES = 40_000


def _plusarg(name, default):
    return int(cocotb.plusargs.get(name, default))


@cocotb.test(timeout_time=cycles_ns(LAYER_CYCLES + 20_000), timeout_unit="ns")
async def test_int8_layer(dut):
    """One context, one small INT8 GCN layer, completion record and outputs against the model."""
    nv = _plusarg("nv", 48)
    flen_in = _plusarg("flen_in", 32)
    flen_out = _plusarg("flen_out", 16)
    env = Env(dut, seed=41)

    # Reset from unknown values and open one context
    dut._log.info("reset, then context 3 with a %d-vertex layer, flen %d to %d", nv, flen_in, flen_out)
    await env.start()
    context = env.context(3, stream=0x103, qos=2, weight=4)
    desc = gcn_int8(env, context, nv, flen_in, flen_out, 41)
    await env.open(context)

    # Post the layer and wait for its completion
    start = env.cycle
    await env.post(context, [desc])
    await env.wait_done(context, LAYER_CYCLES)
    dut._log.info("layer done in %d cycles", env.cycle - start)

    # Compare registers, the completion record and the outputs with the model
    await env.check_context(context)
    env.finish()
