import random

import cocotb

from rjec_model import Tables
from rjec_model.tables import inverse_width
from stimulus import EventSource, pauses, random_config, stray_words
from tb import Bench, REGS

PHASES = 3
EVENTS = 150
FAULT_RATE = 0.12
STRAY_RATE = 0.05
GAP_RATE = 0.2


def narrow(tables, rng):
    """Moves the outer edges inwards, so that jets near the eta limits are clamped."""
    tables.edges[0] = rng.randint(-1023, tables.edges[1] - 1)
    tables.edges[64] = rng.randint(tables.edges[63] + 1, 1024)
    tables.invw[0] = inverse_width(tables.edges[1] - tables.edges[0])
    tables.invw[63] = inverse_width(tables.edges[64] - tables.edges[63])


@cocotb.test()
async def random_traffic(dut):
    rng = random.Random(3)
    bench = await Bench.create(dut, budget=150000)
    faults = {}

    for phase in range(PHASES):
        tables = Tables.random(rng)
        if phase % 2:
            narrow(tables, rng)
        config = random_config(rng)
        bench.log.info("phase %d: %s", phase, config)
        await bench.load_tables(tables)
        await bench.configure(config)
        await bench.set_mode(True)

        bench.source.set_pause_generator(pauses(rng, rng.choice((0.02, 0.1, 0.25))))
        source = EventSource(rng, tables)
        for _ in range(EVENTS):
            if rng.random() < FAULT_RATE:
                fault, words = source.faulty_event()
                faults[fault] = faults.get(fault, 0) + 1
            else:
                words = source.event()
            await bench.send_frame([data for data, _ in words])
            if rng.random() < STRAY_RATE:
                for data, _ in stray_words(rng):
                    await bench.send_frame([data])
            if rng.random() < GAP_RATE:
                await bench.source.wait()
                await bench.cycles(rng.randint(1, 30))
        await bench.source.wait()
        bench.source.clear_pause_generator()
        await bench.cycles(300)

        await bench.set_mode(False)
        await bench.wait_config_active()

    bench.log.info("faults sent: %s", faults)
    counters = await bench.read_counters()
    bench.log.info("counters: %s", counters)
    assert counters[REGS.COUNT_EVENTS] >= PHASES * EVENTS
    bench.check()
