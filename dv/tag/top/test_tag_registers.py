import random

import cocotb

from tag.model.forest import (LEAVES_PER_TREE, NODES_PER_TREE, NUM_TREES, leaf_address, leaf_register,
                              node_address, node_register)
from tag.model.reference import RESET_VALUES
from tag.top.tag_stimulus import REG, EventSource, Forest, stray_word
from tag.top.tag_tb import TagBench

READ_ONLY = ("ID", "VERSION", "LATENCY", "STATUS") + tuple(f"COUNTER{k}" for k in range(6))
GATED = ("BIAS", "WP0", "WP1", "WP2")
FIELD_MASKS = {"CONTROL": 0x1, "BIAS": 0x3FFFF, "WP0": 0xFFFFF, "WP1": 0xFFFFF, "WP2": 0xFFFFF}
UNMAPPED = (0x028, 0x02C, 0x07C, 0x098, 0x09C, 0x0FC, 0x100, 0x800, 0xFFC,
            0x1000 + 60, 0x1000 + 64 * 37 + 60, 0x1000 + 64 * 63 + 60,
            0x3000, 0x3004, 0x3800, 0x3FFC)
MISALIGNED = (0x001, 0x012, 0x017, 0x019, 0x1001, 0x1FFE, 0x2002, 0x2FFF, 0x083)


async def expect_error(bench, addr, write=False, data=0, strb=None):
    transfer = await bench.access(addr, write=write, data=data, strb=strb)
    assert transfer.pslverr == 1 and transfer.prdata == 0, \
        f"{transfer!r}: PSLVERR {transfer.pslverr} PRDATA 0x{transfer.prdata:08x}"


@cocotb.test()
async def reset_values_and_fields(dut):
    rng = random.Random(3041)
    bench = await TagBench.create(dut, budget=6000)

    # RESET VALUES
    for name, value in RESET_VALUES.items():
        seen = await bench.read(REG[name])
        assert seen == value, f"{name} reads 0x{seen:08x} after reset, expected 0x{value:08x}"
    latency = await bench.read(REG["LATENCY"])
    assert (latency & 0xFF, latency >> 8 & 0xFF, latency >> 16 & 0xFF) == (104, 24, 76)

    # FIELD WIDTHS, SIGNED FIELDS AS WRITTEN
    for name, mask in FIELD_MASKS.items():
        for value in (0xFFFFFFFF, rng.getrandbits(32), 0x00080000, 0x00020000, 0x0001FFFF, 0):
            transfer = await bench.write(REG[name], value)
            assert not transfer.pslverr, f"write of {name} refused"
            assert await bench.read(REG[name]) == value & mask, f"{name} after writing 0x{value:08x}"
        await bench.write(REG[name], 0)
    await bench.finish(drain=False)


@cocotb.test()
async def refused_transfers(dut):
    rng = random.Random(3042)
    bench = await TagBench.create(dut, budget=8000)

    # READ-ONLY, UNMAPPED AND MISALIGNED
    for name in READ_ONLY:
        await expect_error(bench, REG[name], write=True, data=rng.getrandbits(32))
    for addr in UNMAPPED + MISALIGNED:
        await expect_error(bench, addr)
        await expect_error(bench, addr, write=True, data=rng.getrandbits(32))

    # WRITE STROBES, IGNORED ON READS, AND PPROT
    targets = ("CONTROL", "BIAS", "WP1", "COUNTER_CLEAR")
    for name in targets:
        for strb in (0x0, 0x1, 0x7, 0xE, 0x8):
            await expect_error(bench, REG[name], write=True, data=0xFFFFFFFF, strb=strb)
    for addr in (node_address(5, 3), leaf_address(60, 9)):
        await expect_error(bench, addr, write=True, data=0x5, strb=0xB)
    for name in ("ID", "BIAS", "COUNTER3"):
        transfer = await bench.access(REG[name], strb=0xF)
        assert transfer.pslverr == 0
    transfer = await bench.access(REG["BIAS"], write=True, data=77, prot=0b111)
    assert transfer.pslverr == 0 and await bench.read(REG["BIAS"]) == 77
    assert await bench.read(REG["COUNTER_CLEAR"]) == 0

    # GATED BY CONFIG_ACTIVE
    await bench.access(REG["CONTROL"], write=True, data=1)
    for name in GATED:
        await expect_error(bench, REG[name])
        await expect_error(bench, REG[name], write=True, data=1)
    for _ in range(8):
        tree = rng.randrange(NUM_TREES)
        await expect_error(bench, node_address(tree, rng.randrange(NODES_PER_TREE)))
        await expect_error(bench, node_address(tree, rng.randrange(NODES_PER_TREE)), write=True, data=1)
        await expect_error(bench, leaf_address(tree, rng.randrange(LEAVES_PER_TREE)))
        await expect_error(bench, leaf_address(tree, rng.randrange(LEAVES_PER_TREE)), write=True, data=1)
    assert await bench.read(REG["CONTROL"]) == 1
    assert await bench.read(REG["STATUS"]) == 0
    assert await bench.read(REG["BIAS"]) == 0
    await bench.access(REG["CONTROL"], write=True, data=0)
    await bench.cycles(40)
    assert await bench.read(REG["STATUS"]) == 1
    assert await bench.read(REG["BIAS"]) == 77
    await bench.finish(drain=False)


@cocotb.test()
async def table_read_back(dut):
    """Every one of the 960 nodes and 1,024 leaves reads back as loaded."""
    rng = random.Random(3043)
    bench = await TagBench.create(dut, budget=16000)
    forest = Forest.random(rng)
    await bench.load(forest, mode=False)

    wrong = []
    for tree in range(NUM_TREES):
        for node in range(NODES_PER_TREE):
            transfer = await bench.access(node_address(tree, node))
            want = node_register(*forest.nodes[tree][node])
            if (transfer.prdata, transfer.pslverr) != (want, 0):
                wrong.append(f"NODE {tree}.{node} 0x{transfer.prdata:08x}, expected 0x{want:08x}")
        for leaf in range(LEAVES_PER_TREE):
            transfer = await bench.access(leaf_address(tree, leaf))
            want = leaf_register(forest.leaves[tree][leaf])
            if (transfer.prdata, transfer.pslverr) != (want, 0):
                wrong.append(f"LEAF {tree}.{leaf} 0x{transfer.prdata:08x}, expected 0x{want:08x}")
    assert not wrong, f"{len(wrong)} table entries differ, first {wrong[0]}"
    assert await bench.read(REG["BIAS"]) == forest.bias & 0x3FFFF
    for k in range(3):
        assert await bench.read(REG[f"WP{k}"]) == forest.working_points[k] & 0xFFFFF
    await bench.finish(drain=False)


@cocotb.test()
async def counter_clear(dut):
    """Stray words raise counter 0 three edges after they are sampled. A clear of one counter
    leaves the others, and a clear at the edge of an increment leaves the increment."""
    rng = random.Random(3044)
    source = EventSource(rng)
    bench = await TagBench.create(dut, budget=6000)

    # SOME OF EVERY COUNTER
    items = [stray_word(rng) for _ in range(5)]
    items += [(w, 0) for w in source.event(2)] + source.complete(1)
    words = source.complete(3)
    items += words[:-1] + [(words[-1][0] ^ 1, 1)]
    await bench.play(items)
    await bench.cycles(10)
    before = await bench.read_counters()
    assert before[:3] == [5, 1, 0] and before[4] == 1, f"counters {before}"

    # CLEAR ONE, THEN ALL
    await bench.access(REG["COUNTER_CLEAR"], write=True, data=0b000001)
    assert await bench.read_counters() == [0] + before[1:]
    await bench.access(REG["COUNTER_CLEAR"], write=True, data=0xFFFFFFFF)
    assert await bench.read_counters() == [0] * 6

    # CLEAR AT THE EDGE OF AN INCREMENT, ONE EDGE BEFORE AND ONE AFTER
    for offset, expect in ((3, 1), (2, 1), (4, 0)):
        start = bench.next_edge() + 2
        player = bench.play_soon([stray_word(rng)], start)
        await bench.access(REG["COUNTER_CLEAR"], write=True, data=1, setup=start + offset - 1)
        await player
        await bench.cycles(4)
        seen = await bench.read(REG["COUNTER0"])
        assert seen == expect, f"clear at stray edge + {offset}: counter 0 is {seen}, expected {expect}"
        await bench.access(REG["COUNTER_CLEAR"], write=True, data=1)
    await bench.finish()
