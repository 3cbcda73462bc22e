import random

import cocotb

from rjec_model import Config, Tables
from stimulus import EventSource
from tb import Bench, REGS

ACTIVE = REGS.STATUS_CONFIG_ACTIVE
OPEN = REGS.STATUS_EVENT_OPEN
DRAINING = REGS.STATUS_DRAINING
TIMEOUT = 80
JETS = 6

# A read returns the state just before its access edge. At the closing edge the event is still
# open, and at the next edge it is closed unless a header closed it and opened its own event
# there. In configuration mode CONFIG_ACTIVE stays set and nothing drains. In run mode
# CONFIG_ACTIVE is clear and bit 2 stays set until the edge after the summary at close + S.
# close, access edge minus closing edge, STATUS in configuration mode, STATUS in run mode
CASES = (
    ("trailer", 0, ACTIVE | OPEN, DRAINING | OPEN),
    ("trailer", 1, ACTIVE, DRAINING),
    ("header", 0, ACTIVE | OPEN, DRAINING | OPEN),
    ("header", 1, ACTIVE | OPEN, DRAINING | OPEN),
    ("timeout", 0, ACTIVE | OPEN, DRAINING | OPEN),
    ("timeout", 1, ACTIVE, DRAINING),
)


def closing_stream(source, close):
    """Words from a header with six jets to the word that closes its event, and that edge's offset.

    The header is at offset 0 and the jets at 1 to 6. A timeout closes at offset TIMEOUT, the first
    edge at which the count from the header reaches it, with no word sampled there."""
    words = source.event(JETS)
    if close == "trailer":
        return words, JETS + 1
    if close == "header":
        return words[:-1] + source.event(2), JETS + 1
    return words[:-1], TIMEOUT


async def status_around_closes(dut, run):
    rng = random.Random(cocotb.RANDOM_SEED)
    bench = await Bench.create(dut, budget=40000)
    tables = Tables.random(rng)
    await bench.load_tables(tables)
    await bench.configure(Config(event_timeout=TIMEOUT))
    if run:
        await bench.set_mode(True)
    source = EventSource(rng, tables)
    mode = "run" if run else "configuration"

    for close, delta, in_config, in_run in CASES:
        expected = in_run if run else in_config
        words, offset = closing_stream(source, close)
        header = bench.edge + 10
        access = header + offset + delta
        player = cocotb.start_soon(bench.play(words, start=header))
        transfer = await bench.transfer(REGS.STATUS, setup=access - 1)
        await player
        bench.log.info("%s mode, %s close at edge %d, STATUS read at edge %d: 0x%x, expected 0x%x",
                       mode, close, header + offset, transfer.access, transfer.prdata, expected)
        assert transfer.access == access and not transfer.pslverr
        bench.expect(transfer.prdata == expected,
                     f"{mode} mode, {close} close at edge {header + offset}: STATUS read at edge "
                     f"{access} returned 0x{transfer.prdata:x}, expected 0x{expected:x}")
        await bench.idle()

    bench.check()


@cocotb.test()
async def status_in_configuration_mode(dut):
    await status_around_closes(dut, run=False)


@cocotb.test()
async def status_in_run_mode(dut):
    await status_around_closes(dut, run=True)
