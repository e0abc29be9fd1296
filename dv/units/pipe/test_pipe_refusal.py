"""Hand-off buffer refusals, run without the checker because every access here is a wrong one"""

import cocotb
import numpy as np
from cocotb.triggers import ReadOnly, RisingEdge

from test_pipe import LANES, Half, info, pack, put, random_values, start, unpack


@cocotb.test()
async def test_foreign_accesses(dut):
    """Writes and reads by a context that does not own the half change and return nothing."""
    bench = await start(dut)
    rng = np.random.default_rng(4)
    owner = Half(ctx=1, flen=256)
    intruder = Half(ctx=2, flen=256)
    await bench.open(0, owner)

    dut._log.info("foreign write, write to a free half, own write")
    bench.drive_write(0, intruder, 3, 0, 0xFFFF, random_values(rng), True, 9)
    await bench.cycle()
    bench.drive_write(1, owner, 3, 0, 0xFFFF, random_values(rng), True, 9)
    await bench.cycle()
    values = random_values(rng)
    bench.drive_write(0, owner, 4, 0, 0xFFFF, values, True, 2)
    owner.write(4, 0, 0xFFFF, values, True, 2)
    await bench.cycle()

    dut._log.info("reads by the owner, by another context, and of a half in the wrong state")
    bench.partial_answers.clear()
    bench.drive_partial(0, 1, 3, 0)
    await bench.cycle()
    bench.drive_partial(0, 1, 4, 0)
    await bench.cycle()
    bench.drive_partial(0, 2, 4, 0)
    await bench.cycle()
    bench.comb_answers.clear()
    dut.s_cr_valid.value = 1
    dut.s_cr_half.value = 0
    dut.s_cr_vertex.value = 4
    await bench.cycle()
    for _ in range(6):
        await bench.cycle()
    zero = np.zeros(LANES, dtype=np.int64)
    assert len(bench.partial_answers) == 3 and len(bench.comb_answers) == 1
    assert np.array_equal(unpack(bench.partial_answers[0], LANES), zero), "foreign write landed"
    assert np.array_equal(unpack(bench.partial_answers[1], LANES), np.array(values)), "own write lost"
    assert np.array_equal(unpack(bench.partial_answers[2], LANES), zero), "foreign read saw data"
    assert bench.comb_answers[0] == (0, 0), "row read of an aggregating half saw data"


@cocotb.test()
async def test_reopen_after_kill(dut):
    """Rows of a killed owner are invisible to the next owner of the half."""
    bench = await start(dut)
    rng = np.random.default_rng(5)
    victim = Half(ctx=3, flen=64)
    await bench.open(1, victim)
    for vertex in range(6):
        bench.drive_write(1, victim, vertex, 0, 0xF, random_values(rng), True, 3)
        await bench.cycle()
    dut.ctx_kill.value = 1 << 3
    for _ in range(2):
        await bench.cycle()

    # A write of the killed context still in flight is dropped
    bench.drive_write(1, victim, 6, 0, 0xF, random_values(rng), True, 3)
    await bench.cycle()
    await ReadOnly()
    assert (int(dut.half_free.value) >> 1) & 1, "killed half not free"
    await RisingEdge(dut.clk)
    tenant = Half(ctx=0, flen=64)
    await bench.open(1, tenant)
    await bench.close(1, tenant)
    await bench.take(1)
    await bench.read_rows(1, tenant, list(range(8)))
    await bench.release(1)
    dut.ctx_kill.value = 0


def drive_hidden(dut, half, ctx, vertex, values):
    dut.s_hw_valid.value = 1
    dut.s_hw_half.value = half
    dut.s_hw_ctx.value = ctx
    dut.s_hw_vertex.value = vertex
    dut.s_hw_first.value = 0
    dut.s_hw_mask.value = 0xF
    dut.s_hw_data.value = pack(values)


@cocotb.test()
async def test_foreign_hidden_writes(dut):
    """Hidden writes by another context, to an aggregating half and after a kill are dropped"""
    bench = await start(dut)
    owner = Half(ctx=1, flen=64, layer_seq=2)
    other = Half(ctx=4, flen=64, layer_seq=3)
    for half, model in ((0, owner), (1, other)):
        vector = put(info(model.ctx, half, model.flen, model.layer_seq), "BW_D_MLP_NEXT", 1)
        dut.s_ivopen_valid.value = 1
        dut.s_ivopen_half.value = half
        dut.s_ivopen_info.value = put(vector, "BW_D_HIDDEN", 64)
        await bench.cycle()
    await bench.close(0, owner)
    await bench.take(0)

    dut._log.info("hidden writes: another context, an aggregating half, the owner")
    drive_hidden(dut, 0, 2, 1, [11] * 64)
    await bench.cycle()
    drive_hidden(dut, 1, 4, 1, [22] * 64)
    await bench.cycle()
    drive_hidden(dut, 0, 1, 2, [33] * 64)
    await bench.cycle()
    await bench.cycle()

    dut._log.info("hidden write after the owner is killed")
    dut.ctx_kill.value = 1 << 1
    drive_hidden(dut, 0, 1, 3, [44] * 64)
    await bench.cycle()
    await bench.cycle()
    dut.ctx_kill.value = 0

    bench.comb_answers.clear()
    for vertex in (1, 2, 3):
        dut.s_cr_valid.value = 1
        dut.s_cr_half.value = 0
        dut.s_cr_vertex.value = vertex
        dut.s_cr_group.value = 0
        dut.s_cr_hidden.value = 1
        await bench.cycle()
    for _ in range(6):
        await bench.cycle()
    answers = [unpack(data, 32) for data, _ in bench.comb_answers]
    assert len(answers) == 3
    assert not answers[0].any(), "hidden write of another context landed"
    assert np.array_equal(answers[1], np.full(32, 33)), "the owner's hidden write was lost"
    assert not answers[2].any(), "hidden write after the kill landed"
    await bench.close(1, other)
    await bench.take(1)
    bench.comb_answers.clear()
    dut.s_cr_valid.value = 1
    dut.s_cr_half.value = 1
    dut.s_cr_vertex.value = 1
    dut.s_cr_hidden.value = 1
    await bench.cycle()
    for _ in range(6):
        await bench.cycle()
    assert not unpack(bench.comb_answers[0][0], 32).any(), "hidden write to an aggregating half landed"
