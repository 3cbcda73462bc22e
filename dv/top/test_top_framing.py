import random

import cocotb

from faults import (COUNTER_NAMES, EVENTS, FLAG_MISSING, STRAY, check_closures, closure_of, counts_of,
                    crc_of, flag_text, narrowed_edges)
from rjec_model import Config, L, S, Tables, header_word, jet_word, trailer_word
from tb import Bench, REGS

SUMMARY_AFTER_LAST_JET_MAX = 16
BAD_RHO = 2000


class Timeline:
    """Input words placed at exact edges, with the closures that they must produce."""

    def __init__(self, tables, config):
        self.tables = tables
        self.config = config
        self.words = {}
        self.closures = []
        self.strays = 0
        self.number = 0
        self.jets_made = 0

    def put(self, edge, word, last=0):
        assert edge not in self.words, f"two words at edge {edge}"
        self.words[edge] = (word, last)

    def jet(self, edge, eta=None):
        n = self.jets_made
        self.jets_made += 1
        if eta is None:
            low, high = self.tables.edges[0], self.tables.edges[64] - 1
            eta = low + (53 * n) % (high - low + 1)
        word = jet_word(60 + (397 * n) % 3000, eta, (97 * n) % 1024, (11 * n) % 64, n % 256)
        self.put(edge, word)
        return edge, word

    def event(self, at, jets, trailer=None, close=None, run_mode=True, rho=40, label="", inside=(),
              etas=None):
        """Header at edge at, jets at the given edges, then a trailer or a close without one."""
        self.number += 1
        header = header_word((0x100 + 7 * self.number) & 0xFFF, self.number, rho, self.number % 256)
        self.put(at, header)
        etas = etas or [None] * len(jets)
        received = [self.jet(edge, eta) for edge, eta in zip(jets, etas)]
        flags = 0
        if trailer is not None:
            words = sorted(received + list(inside))
            self.put(trailer, trailer_word(len(received), crc_of([header] + [w for _, w in words])), 1)
            close = trailer
        else:
            flags = FLAG_MISSING
        for edge, word in inside:
            self.put(edge, word)
            self.strays += 1
        self.closures.append(closure_of(at, header, close, flags, received, self.config, self.tables,
                                        run_mode=run_mode, label=label))
        return header

    def stray(self, edge, word, last=0):
        self.put(edge, word, last)
        self.strays += 1

    async def play(self, bench):
        first, last = min(self.words), max(self.words)
        if first <= bench.edge:
            raise RuntimeError(f"words from edge {first} placed at edge {bench.edge}")
        await bench.play([self.words.get(edge) for edge in range(first, last + 1)], start=first)
        self.words = {}

    def counts(self):
        counts = counts_of(self.closures)
        counts[STRAY] += self.strays
        return counts

    def check(self, bench, counters):
        problems = check_closures(bench.record, sorted(self.closures, key=lambda c: c.close), L, S)
        for k, name in enumerate(COUNTER_NAMES):
            if counters[k] != self.counts()[k]:
                problems.append(f"{name} counter {counters[k]}, expected {self.counts()[k]}")
        return problems


async def running_bench(dut, budget, tables, config=None, run=True):
    bench = await Bench.create(dut, budget=budget)
    await bench.load_tables(tables)
    await bench.configure(config or Config())
    if run:
        await bench.set_mode(True)
    return bench


async def set_timeout(bench, timeline, value):
    await bench.set_mode(False)
    await bench.wait_config_active()
    await bench.write(REGS.EVENT_TIMEOUT, value)
    await bench.set_mode(True)
    timeline.config = Config(event_timeout=value)


async def finish(bench, timeline, problems=()):
    await bench.cycles(S + 10)
    counters = await bench.read_counters()
    problems = list(problems) + timeline.check(bench, counters)
    bench.log.info("counters: %s", ", ".join(f"{n} {v}" for n, v in zip(COUNTER_NAMES, counters)))
    try:
        bench.check()
    except AssertionError as error:
        problems.append(f"model comparison: {error}")
    for line in problems[:30]:
        bench.log.error(line)
    assert not problems, f"{len(problems)} problems, first: {problems[0]}"


def framing_tables():
    return narrowed_edges(Tables.flat(), random.Random(cocotb.RANDOM_SEED))


@cocotb.test()
async def header_closes_event(dut):
    tables = framing_tables()
    bench = await running_bench(dut, 30000, tables)
    timeline = Timeline(tables, Config())

    # MISSING TRAILER, THEN A GOOD HEADER AT ONCE
    base = bench.edge + 10
    timeline.event(base, [base + n for n in range(1, 6)], close=base + 6, label="no trailer")
    timeline.event(base + 6, [base + 7, base + 8, base + 9], trailer=base + 10, label="opened by the closing header")

    # HEADERS ON CONSECUTIVE CYCLES
    base += 20
    timeline.event(base, [base + n for n in range(1, 5)], close=base + 5, label="four jets, no trailer")
    timeline.event(base + 5, [], close=base + 6, label="header only")
    timeline.event(base + 6, [], close=base + 7, label="header only")
    timeline.event(base + 7, [base + 8, base + 9], trailer=base + 10, label="last of a header run")
    base += 20
    timeline.event(base, [], close=base + 1, label="header only")
    timeline.event(base + 1, [], trailer=base + 2, label="empty")

    # BAD RHO ON A CLOSING HEADER
    base += 10
    timeline.event(base, [base + 1], close=base + 2, label="no trailer")
    timeline.event(base + 2, [base + 3], trailer=base + 4, rho=BAD_RHO, label="bad rho, closing header")
    await timeline.play(bench)
    await finish(bench, timeline)


@cocotb.test()
async def full_slots(dut):
    tables = framing_tables()
    bench = await running_bench(dut, 40000, tables)
    timeline = Timeline(tables, Config())
    problems = []

    # SLOTS OF 72 WITH THE TRAILER AT HEADER + 71
    def slot(base, idle_before):
        """64 jets and six idle cycles, idle_before of them right after the header."""
        first = base + 1 + idle_before
        return [first + n for n in range(64)]

    base = bench.edge + 10
    for n, idle_before in enumerate((0, 3, 0, 6)):
        head = base + 72 * n
        timeline.event(head, slot(head, idle_before), trailer=head + 71, label=f"slot {n}")
    await timeline.play(bench)

    # TRAILER AT THE TIMEOUT ITSELF, THE NEXT HEADER ONE EDGE LATER
    await set_timeout(bench, timeline, 71)
    base = bench.edge + 10
    for n, idle_before in enumerate((0, 6, 0)):
        head = base + 72 * n
        timeline.event(head, slot(head, idle_before), trailer=head + 71, label=f"slot {n}, timeout 71")
    await timeline.play(bench)
    await bench.cycles(S + 10)

    # SUMMARY AFTER THE LAST JET
    for closure in timeline.closures:
        last_out = closure.jets[-1][0] + L
        summary = [edge for edge, tdata in bench.record.summaries
                   if tdata & 0xFFF == closure.bx and tdata >> 12 & 0xFFFFFF == closure.number]
        gap = summary[0] - last_out if summary else None
        bench.log.info("%s: trailer %d cycles after the last jet, summary %s cycles after it leaves",
                       closure.label, closure.close - closure.jets[-1][0], gap)
        if gap is None or gap > SUMMARY_AFTER_LAST_JET_MAX:
            problems.append(f"{closure.label}: summary {gap} cycles after the last jet leaves")
    await finish(bench, timeline, problems)


@cocotb.test()
async def timeout_edges(dut):
    tables = framing_tables()
    bench = await running_bench(dut, 60000, tables)
    timeline = Timeline(tables, Config())
    stray_jet = jet_word(500, 0, 0, 0)
    malformed = (0x0123456789ABCDEF, 0)       # kind 00

    for timeout, kinds in ((80, ("trailer", "header", "jet", "malformed")),
                           (10, ("trailer", "header", "jet", "malformed")),
                           (255, ("trailer", "jet"))):
        if timeout != 80:
            await set_timeout(bench, timeline, timeout)
        base = bench.edge + 10
        for kind in kinds:
            for offset in (-1, 0, 1):
                edge = base + timeout + offset
                label = f"timeout {timeout}, {kind} at {offset:+d}"
                jets = [base + 1, base + 2, base + 3]
                if kind == "trailer":
                    if offset <= 0:
                        timeline.event(base, jets, trailer=edge, label=label)
                    else:
                        timeline.event(base, jets, close=base + timeout, label=label)
                        timeline.stray(edge, trailer_word(3, 0), last=1)
                elif kind == "header":
                    timeline.event(base, jets, close=min(edge, base + timeout), label=label)
                    timeline.event(edge, [edge + 1, edge + 2], trailer=edge + 3, label=f"opened, {label}")
                elif kind == "jet":
                    if offset < 0:
                        timeline.event(base, jets + [edge], close=base + timeout, label=label)
                    else:
                        timeline.event(base, jets, close=base + timeout, label=label)
                        timeline.stray(edge, stray_jet)
                else:
                    if offset < 0:
                        timeline.event(base, jets, close=base + timeout, label=label, inside=[(edge, malformed[0])])
                    else:
                        timeline.event(base, jets, close=base + timeout, label=label)
                        timeline.stray(edge, *malformed)
                base += timeout + 12
        await timeline.play(bench)

    # TIMEOUT DISABLED
    await set_timeout(bench, timeline, 0)
    base = bench.edge + 10
    timeline.event(base, [base + 1, base + 300], close=base + 301, label="timeout 0, closed by a header")
    timeline.event(base + 301, [base + 302], trailer=base + 303, label="timeout 0, after a long event")
    await timeline.play(bench)
    await finish(bench, timeline)


@cocotb.test()
async def counter_clear_race(dut):
    tables = framing_tables()
    bench = await running_bench(dut, 30000, tables)
    timeline = Timeline(tables, Config())
    problems = []

    # INCREMENT TIMING
    # A read returns the count as it stood before its access edge, so a fault of a word at edge t
    # shows first in a read at t + 4.
    for offset in (2, 3, 4):
        before = await bench.read(REGS.COUNTER(STRAY))
        t = bench.edge + 12
        timeline.stray(t, jet_word(300, 0, 0, 0))
        play = cocotb.start_soon(timeline.play(bench))
        transfer = await bench.transfer(REGS.COUNTER(STRAY), setup=t + offset - 1)
        await play
        expected = before + (1 if offset >= 4 else 0)
        bench.log.info("stray word at %d, counter read at %d (%+d): %d, expected %d", t, transfer.access,
                       offset, transfer.prdata, expected)
        if transfer.prdata != expected:
            problems.append(f"stray counter read at word + {offset} gives {transfer.prdata}, expected {expected}")
    await bench.write(REGS.COUNTER_CLEAR, 0xFF)

    # CLEAR AGAINST AN INCREMENT
    # The word of each case is sampled at edge t, so its fault lands at t + 3. The clear is swept
    # around that edge and the counter must read 1 while the clear is not later than the increment.
    for counter in (STRAY, EVENTS):
        for offset in (-2, -1, 0, 1, 2):
            base = bench.edge + 10
            for n in range(4):
                if counter == STRAY:
                    timeline.stray(base + n, jet_word(300, 0, 0, 0))
                else:
                    timeline.event(base + 2 * n, [], trailer=base + 2 * n + 1, label="preload")
            await timeline.play(bench)
            await bench.cycles(6)
            before = await bench.read(REGS.COUNTER(counter))

            t = bench.edge + 12
            if counter == STRAY:
                timeline.stray(t, jet_word(300, 0, 0, 0))
            else:
                timeline.event(t - 3, [t - 2], trailer=t, label=f"clear at {offset:+d}")
            play = cocotb.start_soon(timeline.play(bench))
            transfer = await bench.transfer(REGS.COUNTER_CLEAR, write=True, data=1 << counter, setup=t + 2 + offset)
            await play
            await bench.cycles(6)
            value = await bench.read(REGS.COUNTER(counter))
            expected = 1 if offset <= 0 else 0
            bench.log.info("%s counter %d, word at %d, clear at %d (%+d): reads %d, expected %d",
                           COUNTER_NAMES[counter], before, t, transfer.access, offset, value, expected)
            if transfer.access != t + 3 + offset:
                problems.append(f"clear placed at edge {transfer.access}, meant for {t + 3 + offset}")
            if value != expected:
                problems.append(f"{COUNTER_NAMES[counter]} counter reads {value} after a clear at "
                                f"increment {offset:+d}, expected {expected}")
            # the next case starts from what this one left
            timeline.strays = 0
            timeline.closures = []
            await bench.write(REGS.COUNTER_CLEAR, 0xFF)

    try:
        bench.check()
    except AssertionError as error:
        problems.append(f"model comparison: {error}")
    for line in problems:
        bench.log.error(line)
    assert not problems, f"{len(problems)} problems, first: {problems[0]}"


@cocotb.test()
async def mode_change_at_header(dut):
    tables = framing_tables()
    bench = await running_bench(dut, 40000, tables, run=False)
    timeline = Timeline(tables, Config())
    outside = tables.edges[64] + 1

    # RUN WRITTEN AROUND A HEADER
    for offset in (-1, 0, 1):
        base = bench.edge + 12
        run = offset < 0
        timeline.event(base, [base + 1, base + 2, base + 3], trailer=base + 4, run_mode=run,
                       rho=BAD_RHO if offset == 0 else 40, etas=[None, outside, None],
                       label=f"RUN at header {offset:+d}")
        timeline.event(base + 8, [base + 9, base + 10], trailer=base + 11, label=f"after RUN at {offset:+d}")
        play = cocotb.start_soon(timeline.play(bench))
        transfer = await bench.transfer(REGS.CONTROL, write=True, data=1, setup=base + offset - 1)
        await play
        assert transfer.access == base + offset, f"RUN placed at {transfer.access}, meant for {base + offset}"
        await bench.cycles(S + 10)
        await bench.set_mode(False)
        await bench.wait_config_active()

    # CONFIGURATION WRITTEN AROUND A HEADER
    for offset in (-1, 0, 1):
        await bench.set_mode(True)
        base = bench.edge + 12
        run = offset >= 0
        timeline.event(base, [base + 1, base + 2, base + 3], trailer=base + 4, run_mode=run,
                       etas=[outside, None, None], label=f"CONFIG at header {offset:+d}")
        timeline.event(base + 8, [base + 9], trailer=base + 11, run_mode=False, label=f"after CONFIG at {offset:+d}")
        play = cocotb.start_soon(timeline.play(bench))
        transfer = await bench.transfer(REGS.CONTROL, write=True, data=0, setup=base + offset - 1)
        await play
        assert transfer.access == base + offset, f"CONFIG placed at {transfer.access}, meant for {base + offset}"
        await bench.wait_config_active()

    # FAULTS OF CONFIGURATION-MODE EVENTS
    base = bench.edge + 12
    timeline.event(base, [base + n for n in range(1, 67)], trailer=base + 67, run_mode=False,
                   etas=[outside] * 66, label="configuration mode, 66 jets")
    base += 72
    timeline.event(base, [base + 1, base + 2], close=base + 3, run_mode=False, label="configuration mode, no trailer")
    timeline.event(base + 3, [base + 4], trailer=base + 5, run_mode=False, rho=BAD_RHO,
                   label="configuration mode, bad rho on the closing header")
    await timeline.play(bench)

    for closure in timeline.closures:
        bench.log.info("%s: flags %s, forwarded %d", closure.label, flag_text(closure.flags), closure.forwarded)
    await finish(bench, timeline)
