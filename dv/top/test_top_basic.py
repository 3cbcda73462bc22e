import cocotb

from rjec_model import L, S, Config, Tables, event_words
from tb import Bench, REGS


@cocotb.test()
async def registers_and_directed_events(dut):
    bench = await Bench.create(dut, budget=30000)

    # IDENTITY AND RESET VALUES
    assert await bench.read(REGS.ID) == REGS.ID_VALUE
    assert await bench.read(REGS.VERSION) == REGS.VERSION_VALUE
    assert await bench.read(REGS.BUILD_OPTIONS) == bench.build_options
    latency = await bench.read(REGS.LATENCY)
    assert REGS.LATENCY_JET(latency) == L and REGS.LATENCY_SUM(latency) == S, f"LATENCY 0x{latency:x}"
    assert await bench.read(REGS.CONTROL) == 0
    assert await bench.read(REGS.STATUS) == REGS.STATUS_CONFIG_ACTIVE
    assert await bench.read(REGS.COUNTER_CLEAR) == 0
    defaults = Config()
    for addr, value in defaults.apb_writes():
        assert await bench.read(addr) == value, f"{bench.name(addr)} resets to {value}"
    assert await bench.read_counters() == [0] * REGS.NUM_COUNTERS

    # REFUSED TRANSFERS
    await bench.read(REGS.ID + 2, error=True)
    await bench.write(REGS.HT_PT_MIN + 1, 5, error=True)
    await bench.read(REGS.COUNTER_CLEAR + 4, error=True)
    await bench.read(REGS.EVENT_TIMEOUT + 4, error=True)
    await bench.read(REGS.TABLE_EDGE + 4 * 65, error=True)
    await bench.read(REGS.KNOT(3, 5), error=True)
    await bench.write(REGS.COEF(7, 2, 5), 1, error=True)
    await bench.read(0xFFFC, error=True)
    for addr in (REGS.ID, REGS.VERSION, REGS.BUILD_OPTIONS, REGS.LATENCY, REGS.STATUS, REGS.COUNTER(7)):
        await bench.write(addr, 0x55, error=True)
    await bench.write(REGS.HT_PT_MIN, 0x1234, strb=0x3, error=True)
    await bench.write(REGS.EDGE(0), 0x123, strb=0x0, error=True)
    await bench.write(REGS.CONTROL, 1, strb=0x1, error=True)
    assert await bench.read(REGS.HT_PT_MIN) == 0
    assert await bench.read(REGS.CONTROL) == 0
    transfer = await bench.transfer(REGS.VERSION, strb=0x5, prot=0x7)
    assert not transfer.pslverr and transfer.prdata == REGS.VERSION_VALUE, "PSTRB or PPROT not ignored on a read"
    transfer = await bench.transfer(REGS.HT_PT_MIN, write=True, data=3, prot=0x5)
    assert not transfer.pslverr, "PPROT not ignored on a write"
    await bench.write(REGS.HT_PT_MIN, 0)
    await bench.write(REGS.FACTOR(5), 100, error=not bench.pileup)
    await bench.read(REGS.RESIDUAL(10, 3), error=not bench.residual)

    # READ-BACK WIDTHS
    await bench.write(REGS.EDGE(2), 0xFFFFF801)
    assert await bench.read(REGS.EDGE(2)) == 0x801
    await bench.write(REGS.COEF(0, 1, 4), 0xFFF80001)
    assert await bench.read(REGS.COEF(0, 1, 4)) == 0x80001
    await bench.write(REGS.KNOT(63, 4), 0xABCD1234)
    assert await bench.read(REGS.KNOT(63, 4)) == 0x1234
    await bench.write(REGS.HT_ETA_MAX, 0xFFFFFFFF)
    assert await bench.read(REGS.HT_ETA_MAX) == 0x7FF
    await bench.write(REGS.EVENT_TIMEOUT, 0x1FF)
    assert await bench.read(REGS.EVENT_TIMEOUT) == 0xFF

    # RUN ON FLAT TABLES
    tables = Tables.flat()
    await bench.load_tables(tables)
    await bench.configure(Config())
    await bench.write(REGS.CONTROL, 0xFFFFFFFF)
    assert await bench.read(REGS.CONTROL) == 1
    assert not await bench.read(REGS.STATUS) & REGS.STATUS_CONFIG_ACTIVE
    await bench.write(REGS.HT_PT_MIN, 7, error=True)
    await bench.read(REGS.EDGE(0), error=True)
    assert await bench.read(REGS.HT_PT_MIN) == 0

    events = [
        event_words(0x101, 1, 0, 20, [(400, 0, 0, 64)]),
        event_words(0x102, 2, 40, 21, [(100 * n, -900 + 300 * n, 170 * n, 16 * n, n) for n in range(5)]),
        event_words(0x103, 3, 12, 22, []),
        event_words(0x104, 4, 8, 23, [(1000 - 50 * n, 60 * n - 400, 64 * n, 30, 0xAA) for n in range(13)]),
        event_words(0xFFF, 0xFFFFFF, 0xFFF, 0xFF, [(0xFFFF, 1023, 1023, 255, 255), (0, -1024, 0, 0, 0)]),
    ]
    for words in events:
        await bench.send_frame([data for data, _ in words])
    await bench.source.wait()
    await bench.idle()

    assert sum(1 for beat in bench.record.jets if beat[3]) == len(events)
    assert len(bench.record.summaries) == len(events)
    counters = await bench.read_counters()
    assert counters[REGS.COUNT_EVENTS] == len(events), counters
    assert counters[REGS.COUNT_BAD_RHO] == 1, counters

    bench.check()
