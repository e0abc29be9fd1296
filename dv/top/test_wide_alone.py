# Layer time of a wide-layer tenant alone

import cocotb

from graphs import uniform_degree

from env import Env, cycles_ns
from layers import gcn_int8
from test_comb_rate import tile_bound
from test_shares import AGGRESSOR_VERTICES, MEMORY_LATENCY, fixed_memory

WIDE_IN = 1024
WIDE_OUT = 256
WIDE_DEGREE = 2
WIDE_LAYERS = 2
LAYER_WATCHDOG = 200_000


@cocotb.test(timeout_time=cycles_ns(WIDE_LAYERS * LAYER_WATCHDOG), timeout_unit="ns")
async def test_wide_layers_alone(dut):
    """Two INT8 1,024 to 256 layers of one context alone, timed and checked against the model.

    Each interval of 128 vertices holds 16,384 cycles of combination estimate, so the context
    keeps to one half. The layer times are reported without a limit.
    """
    env = Env(dut, seed=481)
    await env.start()
    fixed_memory(env, MEMORY_LATENCY)
    context = env.context(0, stream=0xC00, qos=0, weight=4,
                          sizes=(1 << 16, 1 << 20, 1 << 20, 1 << 18))
    layers = [gcn_int8(env, context, AGGRESSOR_VERTICES, WIDE_IN, WIDE_OUT, 483 + layer,
                       graph=uniform_degree(AGGRESSOR_VERTICES, WIDE_DEGREE, seed=483 + layer))
              for layer in range(WIDE_LAYERS)]
    await env.open(context)

    # Time each layer from the doorbell
    start = env.cycle
    await env.post(context, layers)
    ends = []
    for count in range(1, WIDE_LAYERS + 1):
        await env.wait_done(context, LAYER_WATCHDOG, count=count)
        ends.append(env.cycle - start)
        env.log.info("layer %d done %d cycles after the doorbell", count, ends[-1])
    await env.check_context(context)
    env.finish()

    # Report each layer against its combination at the specified rate
    for number, (desc, begin, end) in enumerate(zip(layers, [0] + ends, ends)):
        combination = desc.nv * tile_bound(desc)
        env.log.info("layer %d: %d cycles, %.2f times its combination of %d cycles at the "
                     "specified rate", number, end - begin, (end - begin) / combination,
                     combination)
