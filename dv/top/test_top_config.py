import random

import cocotb

from packing import OUT_END_WORD, SUMMARY
from rjec_model import Config, S, Tables, event_words, jet_word
from stimulus import EventSource
from tb import Bench, REGS

CONFIG_FLAG = 1 << 6


def spread(words, gap):
    """The words of an event with gap idle cycles after every jet."""
    items = []
    for data, last in words:
        items.append((data, last))
        if data >> 62 == 0b01:
            items += [None] * gap
    return items


@cocotb.test()
async def configuration_and_run_modes(dut):
    rng = random.Random(5)
    bench = await Bench.create(dut, budget=60000)
    first = Tables.random(rng)
    config = Config(ht_pt_min=20, ht_eta_max=900, mht_pt_min=10, mht_eta_max=1000, rho_limit=800,
                    event_timeout=255)
    await bench.load_tables(first)
    await bench.configure(config)
    await bench.set_mode(True)
    source = EventSource(rng, first)

    # RUN MODE REFUSES TABLE AND THRESHOLD ACCESS
    await bench.write(REGS.EDGE(3), 5, error=True)
    await bench.read(REGS.EDGE(3), error=True)
    await bench.write(REGS.COEF(10, 1, 2), 5, error=True)
    await bench.read(REGS.RESIDUAL(4, 4), error=True)
    await bench.write(REGS.FACTOR(0), 5, error=True)
    for addr, value in Config(1, 2, 3, 4, 5, 6).apb_writes():
        await bench.write(addr, value, error=True)
    for addr, value in config.apb_writes():
        assert await bench.read(addr) == value, f"{bench.name(addr)} changed by a refused write"
    await bench.read(REGS.STATUS)
    await bench.read(REGS.COUNTER(0))
    await bench.write(REGS.COUNTER_CLEAR, 0xFF)

    # MODE = CONFIG IN MID-EVENT
    draining = spread(event_words(0xD00, 0xD00, 40, 12, source.jets(64)), 2)
    player = cocotb.start_soon(bench.play(draining))
    await bench.cycles(40)
    written = await bench.set_mode(False)
    refused = 0
    while True:
        table = await bench.write(REGS.EDGE(3), first.edges[3] + 1, error=None)
        threshold = await bench.write(REGS.HT_PT_MIN, 99, error=None)
        if not table.pslverr and not threshold.pslverr:
            break
        refused += table.pslverr
        await bench.read(REGS.STATUS)
    await player
    bench.log.info("MODE = CONFIG at edge %d, %d table writes refused, first accepted at edge %d",
                   written, refused, table.access)
    assert refused > 0, "table write accepted while the run-mode event was still open"
    drained = [beat for beat in bench.record.jets if beat[2] == 0xD00]
    assert len(drained) == 65 and drained[-1][3], f"{len(drained)} beats of the draining event"
    assert await bench.read(REGS.STATUS) & REGS.STATUS_CONFIG_ACTIVE
    assert await bench.read(REGS.HT_PT_MIN) == 99
    assert await bench.read(REGS.EDGE(3)) == (first.edges[3] + 1) & 0xFFF
    await bench.read(REGS.KNOT(1, 1))
    await bench.write(REGS.EDGE(3), first.edges[3])
    await bench.write(REGS.HT_PT_MIN, config.ht_pt_min)

    # CONFIGURATION-MODE EVENTS
    quiet = event_words(0x0C1, 0xC1, 0xFFF, 9, [(500, 1023, 1, 2), (0xFFFF, -1024, 3, 4)], crc=0)
    await bench.play(quiet + [None] * 3 + event_words(0x0C2, 0xC2, 5, 6, []))
    await bench.idle()
    assert not [beat for beat in bench.record.jets if beat[2] in (0x0C1, 0x0C2) and not beat[3]]
    for number in (0xC1, 0xC2):
        summary = [SUMMARY.unpack(t) for _, t in bench.record.summaries
                   if SUMMARY.unpack(t)["event_number"] == number]
        assert len(summary) == 1 and summary[0]["flags"] & CONFIG_FLAG
        assert summary[0]["top"] == summary[0]["ht"] == summary[0]["mhtx"] == summary[0]["mhty"] == 0
        end = [OUT_END_WORD.unpack(t) for _, t, _, last in bench.record.jets
               if last and OUT_END_WORD.unpack(t)["event_number"] == number]
        assert len(end) == 1 and end[0]["flags"] & CONFIG_FLAG and end[0]["jets_forwarded"] == 0

    # NEW TABLES AND THRESHOLDS
    second = Tables.random(rng)
    await bench.load_tables(second)
    await bench.configure(Config(ht_pt_min=0, ht_eta_max=1024, mht_pt_min=300, mht_eta_max=600,
                                 rho_limit=0xFFF, event_timeout=80))
    source.tables = second

    # MODE WRITES AT THE EDGE OF A HEADER: the header still sees the old mode
    numbers = []
    for mode in (1, 0):
        items = []
        for count in (5, 3):
            items += source.event(count)
            numbers.append(source.number)
        header = bench.edge + 20
        cocotb.start_soon(bench.play(items, start=header))
        transfer = await bench.transfer(REGS.CONTROL, write=True, data=mode, setup=header - 1)
        assert transfer.access == header and not transfer.pslverr
        await bench.idle()
    flags = {OUT_END_WORD.unpack(t)["event_number"]: OUT_END_WORD.unpack(t)["flags"]
             for _, t, _, last in bench.record.jets if last}
    assert [bool(flags[n] & CONFIG_FLAG) for n in numbers] == [True, False, False, True], \
        [flags[n] for n in numbers]
    await bench.wait_config_active()
    await bench.set_mode(True)

    # COUNTER READS AROUND AN INCREMENT: a stray word at edge t counts at edge t + 3
    await bench.play([(jet_word(1, 1, 1, 1), 0)] * 5)
    for delta in (2, 3, 4):
        stray = bench.edge + 10
        cocotb.start_soon(bench.play([(jet_word(1, 1, 1, 1), 0)], start=stray))
        transfer = await bench.transfer(REGS.COUNTER(REGS.COUNT_STRAY), setup=stray + delta - 1)
        assert transfer.access == stray + delta

    # COUNTER CLEAR AT THE EDGE OF AN INCREMENT
    await bench.cycles(5)
    stray = bench.edge + 10
    cocotb.start_soon(bench.play([(jet_word(1, 1, 1, 1), 0)], start=stray))
    transfer = await bench.transfer(REGS.COUNTER_CLEAR, write=True, data=1 << REGS.COUNT_STRAY,
                                    setup=stray + 2)
    assert transfer.access == stray + 3
    value = await bench.read(REGS.COUNTER(REGS.COUNT_STRAY))
    bench.expect(value == 1, f"stray counter {value} after a clear at the edge of its increment, expected 1")

    for _ in range(20):
        await bench.play(source.event() + [None] * rng.randint(0, 5))
    await bench.idle(S + 10)
    await bench.read_counters()
    bench.check()
