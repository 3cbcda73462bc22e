import random

import cocotb

from menu.model.reference import NUM_RATES, RESET_VALUES
from menu.top.menu_stimulus import REG, EventSource, corrupt, random_menu, slot_items, stray_word
from menu.top.menu_tb import MenuBench, bit_totals, counts

# Field widths of the configuration registers as the register table gives them
FIELD_MASKS = {"FINAL_MASK": 0xFFFFFFFF, "VETO_MASK": 0xFFFFFFFF, "SUM": 0x800FFFFF,
               "CUT_CTRL": 0xFFFF1F01, "CUT_PT": 0x0000FFFF, "CUT_ETA": 0x000007FF,
               "PAIR_CTRL": 0x00000FFF, "PAIR_DETA": 0x0FFF0FFF, "PAIR_DPHI": 0x03FF03FF,
               "PAIR_DR2_MIN": 0x0001FFFF, "PAIR_DR2_MAX": 0x0001FFFF,
               "PAIR_MASS_MIN": 0xFFFFFFFF, "PAIR_MASS_MAX": 0xFFFFFFFF,
               "ALGO_TRUE": 0x0FFFFFFF, "ALGO_FALSE": 0x0FFFFFFF, "PRESCALE": 0x00FFFFFF}
CONFIG = {name: FIELD_MASKS[name.rstrip("0123456789")] for name in REG
          if name.rstrip("0123456789") in FIELD_MASKS}
READ_ONLY = ["ID", "VERSION", "LATENCY", "STATUS"] + [f"COUNTER{k}" for k in range(5)] + \
    [f"RATE{i}" for i in range(NUM_RATES)]
UNMAPPED = [0x01C, 0x028, 0x02C, 0x03C, 0x050, 0x07C, 0x094, 0x098, 0x09C, 0x0FC, 0x480, 0x4FC,
            0x608, 0x60C, 0x700, 0x800, 0xFFC]
UNMAPPED += [0x10C + 16 * k for k in range(16)] + [0x21C + 32 * p for p in range(8)]
MISALIGNED = [0x001, 0x002, 0x003, 0x012, 0x019, 0x103, 0x206, 0x21A, 0x301, 0x402, 0x501, 0x603,
              0x00D, 0x01B]


async def expect_error(bench, addr, write=False, data=0, strb=None):
    transfer = await bench.access(addr, write=write, data=data, strb=strb)
    assert transfer.pslverr == 1 and transfer.prdata == 0, \
        f"{transfer!r}: PSLVERR {transfer.pslverr} PRDATA 0x{transfer.prdata:08x}"


@cocotb.test()
async def reset_values(dut):
    bench = await MenuBench.create(dut, budget=4000)
    for name in REG:
        seen = await bench.read(REG[name])
        assert seen == RESET_VALUES[name], \
            f"{name} reads 0x{seen:08x} after reset, expected 0x{RESET_VALUES[name]:08x}"
    assert await bench.read(REG["ID"]) == 0x4D454E55
    assert await bench.read(REG["VERSION"]) == 0x00010000
    latency = await bench.read(REG["LATENCY"])
    assert (latency & 0xFF, latency >> 8 & 0xFF, latency >> 16 & 0xFF, latency >> 24) == (100, 20, 16, 0)
    assert await bench.read(REG["STATUS"]) == 1
    await bench.finish(drain=False)


@cocotb.test()
async def configuration_read_back(dut):
    """Every configuration register holds exactly its fields: all ones, a random value and zero
    written, each read back."""
    rng = random.Random(4061)
    bench = await MenuBench.create(dut, budget=12000)
    wrong = []
    for value in (0xFFFFFFFF, None, 0):
        written = {}
        for name, mask in CONFIG.items():
            data = rng.getrandbits(32) if value is None else value
            transfer = await bench.access(REG[name], write=True, data=data)
            assert transfer.pslverr == 0, f"write of {name} refused"
            written[name] = data & mask
        for name in CONFIG:
            seen = await bench.read(REG[name])
            if seen != written[name]:
                wrong.append(f"{name} reads 0x{seen:08x}, expected 0x{written[name]:08x}")
    assert not wrong, f"{len(wrong)} registers differ, first {wrong[0]}"
    await bench.finish(drain=False)


@cocotb.test()
async def refused_transfers(dut):
    """Unmapped and misaligned addresses, writes of read-only registers and writes with PSTRB
    other than 1111 end with PSLVERR and PRDATA zero and change nothing. PSTRB on reads and
    PPROT are ignored."""
    rng = random.Random(4062)
    source = EventSource(rng)
    bench = await MenuBench.create(dut, budget=16000)

    # READ-ONLY, UNMAPPED AND MISALIGNED
    for name in READ_ONLY:
        await expect_error(bench, REG[name], write=True, data=rng.getrandbits(32))
    for addr in UNMAPPED + MISALIGNED:
        await expect_error(bench, addr)
        await expect_error(bench, addr, write=True, data=rng.getrandbits(32))

    # WRITE STROBES
    await bench.play([stray_word(rng) for _ in range(3)])
    await bench.cycles(4)
    for name in ("CONTROL", "LATCH", "COUNTER_CLEAR", "FINAL_MASK", "CUT_CTRL3", "PAIR_MASS_MAX7",
                 "ALGO_TRUE31", "PRESCALE0", "SUM2"):
        for strb in (0x0, 0x1, 0x7, 0xE, 0x8, 0x5):
            await expect_error(bench, REG[name], write=True, data=0xFFFFFFFF, strb=strb)
    assert await bench.read(REG["COUNTER0"]) == 3
    assert await bench.read(REG["CONTROL"]) == 0
    assert await bench.read(REG["CUT_CTRL3"]) == 0

    # READS WITH ANY STROBE, PPROT IGNORED, WRITE-ONLY REGISTERS READ ZERO
    for name in ("ID", "STATUS", "COUNTER0", "RATE65", "PRESCALE31"):
        transfer = await bench.access(REG[name], strb=rng.randrange(16), prot=rng.randrange(8))
        assert transfer.pslverr == 0
    transfer = await bench.access(REG["SUM1"], write=True, data=0x8000_0123, prot=0b111)
    assert transfer.pslverr == 0 and await bench.read(REG["SUM1"]) == 0x8000_0123
    assert await bench.read(REG["COUNTER_CLEAR"]) == 0
    assert await bench.read(REG["LATCH"]) == 0

    # A WRITE ANSWERS PRDATA ZERO
    transfer = await bench.access(REG["FINAL_MASK"], write=True, data=0xA5A5A5A5)
    assert transfer.pslverr == 0 and transfer.prdata == 0
    await bench.play(source.complete())
    await bench.finish()


@cocotb.test()
async def rates_and_counters(dut):
    """Traffic with every fault class, then a latch: every rate copy and fault counter read,
    copies against the records' bits and counters against the faults injected."""
    rng = random.Random(4063)
    source = EventSource(rng)
    bench = await MenuBench.create(dut, budget=30000)
    await bench.load(random_menu(rng, source))

    injected = {}
    items = []
    for case in range(80):
        if case % 4 == 3:
            fault = rng.choice(("stray_inside", "malformed_object", "jet_13", "length", "crc"))
            words, raised = corrupt(source, fault)
            for name, value in raised.items():
                injected[name] = injected.get(name, 0) + value
        else:
            words = source.complete()
        items += slot_items(words, rng, header="first")
    await bench.play(items)
    await bench.drain()
    before = await bench.read_rates()
    assert not any(before), "rate copies set before the first latch"
    await bench.latch()
    rates = await bench.read_rates()
    assert rates == bit_totals(bench.records), "rate copies are not the sums of the records' bits"
    assert await bench.read_counters() == counts(**injected)

    # A SECOND LATCH WITH NO TRAFFIC EMPTIES THE COPIES
    await bench.latch()
    assert not any(await bench.read_rates())
    await bench.finish()
