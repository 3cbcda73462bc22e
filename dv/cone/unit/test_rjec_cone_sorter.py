import random

import cocotb
from cocotb.triggers import FallingEdge, ReadOnly

from cone.unit import cone_front_packing as fmt
from cone.unit.cone_front_bench import read_bits, start_clock, start_watchdog

MAX_CANDS = 64
SEARCH_CYCLES = 66
START_LIMIT = 74
QUEUE_DEPTH = 4
MAX_JETS = 16
RECORD_LATENCY = 150
TIME_MODULUS = 256
BEAT_LATENCY = 2

CASES = [
    "handoff_with_cand", "drop_with_cand", "handoff_with_close", "drop_with_close",
    "held_at_handoff", "drop_then_search", "age_at_limit", "age_over_limit", "queue_full",
    "queue_full_holding", "blocked_overrun", "held_overrun", "cand_blocks", "blocked_cand",
    "incomplete_holding", "incomplete_empties", "full_drop", "full_push", "two_overruns",
    "close_search", "close_held",
]


# REFERENCE MODEL

class SorterModel:
    """The four steps of the sorter and the queue-full drop, one edge per call."""

    def __init__(self):
        self.reset()

    def reset(self):
        self.cells = []
        self.held = None
        self.blocked = False

    def insert(self, cand, cases):
        position = sum(1 for cell in self.cells if cell["pt"] >= cand["pt"])
        if position >= MAX_CANDS:
            cases.add("full_drop")
            return
        if len(self.cells) == MAX_CANDS:
            cases.add("full_push")
        self.cells.insert(position, cand)
        del self.cells[MAX_CANDS:]

    def step(self, edge):
        """Returns (alloc, hand-off events, overrun count, cases) of one edge."""
        alloc = None
        events = []
        overruns = 0
        cases = set()
        close = edge.close

        # step 1
        released_search = False
        if self.held is not None and edge.search_free:
            entry, header_time = self.held
            age = (edge.cycle + 1 - header_time) % TIME_MODULUS
            if age > START_LIMIT:
                events.append(("drop", entry))
                overruns += 1
                cases.add("age_over_limit")
                if edge.cand is not None:
                    cases.add("drop_with_cand")
                if close is not None:
                    cases.add("drop_with_close")
            else:
                events.append(("search", entry))
                released_search = True
                if age == START_LIMIT:
                    cases.add("age_at_limit")
                if edge.cand is not None:
                    cases.add("handoff_with_cand")
                if close is not None:
                    cases.add("handoff_with_close")
            self.cells = []
            self.held = None
        holding = self.held is not None

        # step 2
        if edge.cand is not None:
            if holding:
                self.blocked = True
                cases.add("cand_blocks")
            elif self.blocked:
                cases.add("blocked_cand")
            else:
                self.insert(edge.cand, cases)

        # step 3
        if close is not None and not close["complete"]:
            if holding:
                cases.add("incomplete_holding")
            else:
                self.cells = []
                cases.add("incomplete_empties")
            self.blocked = False

        # step 4 and the queue-full drop
        if close is not None and close["complete"]:
            if edge.queue_full:
                overruns += 1
                cases.add("queue_full")
                if holding:
                    cases.add("queue_full_holding")
                else:
                    self.cells = []
            else:
                overrun = self.blocked or holding
                alloc = (int(overrun), close["info"])
                if self.blocked:
                    overruns += 1
                    cases.add("blocked_overrun")
                elif holding:
                    overruns += 1
                    cases.add("held_overrun")
                elif edge.search_free and not released_search:
                    events.append(("search", edge.alloc_entry))
                    self.cells = []
                    cases.add("close_search")
                    if events[0][0] == "drop":
                        cases.add("drop_then_search")
                else:
                    self.held = (edge.alloc_entry, close["info"]["header_time"])
                    cases.add("close_held")
                    if released_search:
                        cases.add("held_at_handoff")
            self.blocked = False
        if overruns == 2:
            cases.add("two_overruns")
        return alloc, events, overruns, cases


# STIMULUS

class Edge:
    """Sorter inputs as they stand just before one rising edge."""

    __slots__ = ("rst", "cand", "close", "search_free", "queue_full", "alloc_entry", "cycle")

    def __init__(self):
        self.rst = 1
        self.cand = None
        self.close = None
        self.search_free = 1
        self.queue_full = 0
        self.alloc_entry = 0
        self.cycle = 0


class Plan:
    """Candidates and closes at sorter edges, with the search and queue they meet.

    Edges use one numbering for the framer and the sorter, so an event whose
    header was transferred at edge h has age e - h at sorter edge e. In random
    mode a search lasts a random number of edges and the queue is full at
    random closes. Otherwise a search lasts 66 edges and an entry is given back
    when the jet record of its event, the longer one, has been sent.
    """

    def __init__(self, seed, random_mode=False):
        self.rng = random.Random(seed)
        self.random_mode = random_mode
        self.offset = self.rng.randrange(TIME_MODULUS)
        self.beats = {}
        self.busy = set()
        self.full = set()
        self.resets = set()
        self.end = 0

    def pt(self):
        return self.rng.getrandbits(16)

    def cand(self, edge, pt=None):
        assert edge not in self.beats, f"two beats at edge {edge}"
        cand = {"pid": self.rng.randrange(5), "phi": self.rng.getrandbits(10),
                "eta": self.rng.randrange(-1024, 1024), "pt": self.pt() if pt is None else pt}
        self.beats[edge] = ("cand", cand)
        self.end = max(self.end, edge + 1)

    def close(self, edge, header, complete=True, cands=0):
        assert edge not in self.beats, f"two beats at edge {edge}"
        flags = {"crc": self.rng.getrandbits(1), "length": self.rng.getrandbits(1),
                 "over_length": int(cands > MAX_CANDS)}
        info = {"bx": self.rng.getrandbits(12), "event_number": self.rng.getrandbits(24),
                "rho": self.rng.getrandbits(12), "vertices": self.rng.getrandbits(8),
                "header_time": (header + self.offset) % TIME_MODULUS,
                "cand_count": min(cands, 127), "flags": flags}
        self.beats[edge] = ("close", {"complete": complete, "info": info, "header": header,
                                      "cands": cands})
        self.end = max(self.end, edge + 1)

    def event(self, header, cands, close, complete=True, pts=None):
        """An event of framer words: candidates on the given word edges, closed at close."""
        for index, word_edge in enumerate(cands):
            assert header < word_edge < close
            self.cand(word_edge + BEAT_LATENCY, None if pts is None else pts[index])
        self.close(close + BEAT_LATENCY, header, complete, len(cands))

    def search_busy(self, first, last):
        self.busy.update(range(first, last + 1))

    def queue_full(self, edge):
        self.full.add(edge)

    def reset(self, edge, count=2):
        self.resets.update(range(edge, edge + count))
        self.end = max(self.end, edge + count)

    def random_busy(self, edge):
        """End of a random search; some end at the edge of the first or second close."""
        if self.rng.random() < 0.4:
            closes = [e for e in range(edge + 2, edge + 120)
                      if self.beats.get(e, (None,))[0] == "close"]
            if closes:
                return self.rng.choice(closes[:2])
        return edge + self.rng.randrange(2, 100)

    def build(self, tail=8):
        """Runs the model over the plan and returns the edges and the expected outputs."""
        model = SorterModel()
        edges = []
        results = []
        cells = []
        busy_until = 0
        release = [0] * QUEUE_DEPTH
        for e in range(self.end + tail):
            edge = Edge()
            edge.cycle = (e - 1 + self.offset) % TIME_MODULUS
            cells.append(list(model.cells))
            if e in self.resets:
                edge.rst = 0
                model.reset()
                busy_until = 0
                release = [0] * QUEUE_DEPTH
                edges.append(edge)
                results.append(None)
                continue
            kind, beat = self.beats.get(e, (None, None))
            if kind == "cand":
                edge.cand = beat
            elif kind == "close":
                edge.close = beat
            edge.search_free = int(e >= busy_until and e not in self.busy)
            free = [i for i in range(QUEUE_DEPTH) if release[i] <= e]
            if self.random_mode:
                edge.queue_full = int(self.rng.random() < 0.15 or e in self.full)
                edge.alloc_entry = self.rng.randrange(QUEUE_DEPTH)
            else:
                edge.queue_full = int(not free or e in self.full)
                edge.alloc_entry = free[0] if free else self.rng.randrange(QUEUE_DEPTH)

            result = model.step(edge)
            alloc, events, _, _ = result
            if any(kind == "search" for kind, _ in events):
                busy_until = e + SEARCH_CYCLES
                if self.random_mode:
                    busy_until = self.random_busy(e)
            if alloc is not None:
                jets = min(beat["cands"], MAX_JETS)
                release[edge.alloc_entry] = max(beat["header"] + RECORD_LATENCY + jets + 1, e + 1)
            edges.append(edge)
            results.append(result)
        cells.append(list(model.cells))
        return edges, results, cells


def port_events(results):
    """Hand-off port value expected before each edge.

    A hand-off and an age drop at one edge share the port: the hand-off goes
    out at its edge and the drop at the next one.
    """
    port = [None] * (len(results) + 1)
    for e, result in enumerate(results):
        if result is None:
            continue
        for kind, entry in result[1]:
            at = e
            if kind == "drop" and any(k == "search" for k, _ in result[1]):
                at = e + 1
                if at < len(results) and results[at] is None:
                    continue
            assert port[at] is None, f"two hand-off port values at edge {at}"
            port[at] = (1, int(kind == "search"), entry)
    return port


# TESTBENCH

def cells_bits(cells):
    bits = 0
    for index, cand in enumerate(cells):
        bits |= fmt.CELL.pack(valid=1, cand=fmt.pack_cand(cand)) << (fmt.CELL.width * index)
    return bits


def show_cells(bits):
    out = []
    for index in range(MAX_CANDS):
        cell = fmt.CELL.unpack(bits >> (fmt.CELL.width * index))
        if cell["valid"]:
            out.append(fmt.unpack_cand(cell["cand"])["pt"])
    return out


def drive(dut, edge, junk):
    dut.rst_ni.value = edge.rst
    if edge.cand is not None:
        dut.cand_i.value = fmt.CAND_BEAT.pack(valid=1, cand=fmt.pack_cand(edge.cand))
    else:
        dut.cand_i.value = fmt.CAND_BEAT.pack(valid=0, cand=junk.getrandbits(fmt.CAND.width))
    info_bits = junk.getrandbits(fmt.CONTEXT.width)
    complete = incomplete = 0
    if edge.close is not None:
        info_bits = fmt.pack_context(edge.close["info"])
        complete = int(edge.close["complete"])
        incomplete = 1 - complete
    dut.close_i.value = fmt.CLOSE_BEAT.pack(complete=complete, incomplete=incomplete,
                                            event_info=info_bits)
    dut.cycle_i.value = edge.cycle
    dut.search_free_i.value = edge.search_free
    dut.queue_full_i.value = edge.queue_full
    dut.alloc_entry_i.value = edge.alloc_entry


def check_registered(dut, e, cells, overruns):
    errors = []
    value, known = read_bits(dut.cells_o)
    if known != (1 << (fmt.CELL.width * MAX_CANDS)) - 1:
        errors.append("cells unknown")
    elif value != cells_bits(cells):
        errors.append(f"cells {show_cells(value)}, expected {[c['pt'] for c in cells]}")
    value, known = read_bits(dut.overrun_o)
    if known != 3:
        errors.append("overrun_o unknown")
    elif value != overruns:
        errors.append(f"overrun_o {value}, expected {overruns}")
    return [f"before edge {e}: {line}" for line in errors]


def check_decisions(dut, e, alloc, port):
    errors = []
    value, known = read_bits(dut.alloc_o)
    fields = fmt.ALLOCATE.unpack(value)
    if not known >> (fmt.ALLOCATE.width - 1) & 1:
        errors.append("alloc_o.valid unknown")
    elif alloc is None and fields["valid"]:
        errors.append("unexpected allocation")
    elif alloc is not None:
        want = fmt.ALLOCATE.pack(valid=1, overrun=alloc[0], event_info=fmt.pack_context(alloc[1]))
        if known != (1 << fmt.ALLOCATE.width) - 1:
            errors.append("allocation unknown")
        elif value != want:
            errors.append(f"allocation {fmt.ALLOCATE.unpack(value)}, expected overrun "
                          f"{alloc[0]} and {alloc[1]}")

    value, known = read_bits(dut.handoff_o)
    fields = fmt.HANDOFF.unpack(value)
    if not known >> (fmt.HANDOFF.width - 1) & 1:
        errors.append("handoff_o.valid unknown")
    elif port is None and fields["valid"]:
        errors.append(f"unexpected hand-off {fields}")
    elif port is not None:
        if known != (1 << fmt.HANDOFF.width) - 1:
            errors.append("hand-off unknown")
        elif (fields["valid"], fields["search"], fields["entry"]) != port:
            errors.append(f"hand-off {fields}, expected valid, search, entry {port}")
    return [f"at edge {e}: {line}" for line in errors]


async def run_plan(dut, plan):
    """Drives the plan and checks every output in every cycle; returns the case tally."""
    edges, results, cells = plan.build()
    port = port_events(results)
    junk = random.Random(len(edges))
    assert len(dut.cells_o) == fmt.CELL.width * MAX_CANDS
    assert len(dut.alloc_o) == fmt.ALLOCATE.width

    in_reset = Edge()
    in_reset.rst = 0
    clock = await start_clock(dut, lambda: drive(dut, in_reset, junk))
    await FallingEdge(dut.clk_i)
    guard = start_watchdog(dut, len(edges) + 16)

    # Registered outputs are read at the falling edge before the inputs change,
    # and the decisions once the new inputs have settled.
    errors = []
    for e, edge in enumerate(edges):
        await FallingEdge(dut.clk_i)
        before = results[e - 1] if e > 0 else None
        errors += check_registered(dut, e, cells[e], before[2] if before else 0)
        drive(dut, edge, junk)
        await ReadOnly()
        alloc = results[e][0] if results[e] else None
        errors += check_decisions(dut, e, alloc, port[e])
        if len(errors) > 20:
            break
    guard.cancel()
    clock.stop()

    for line in errors[:20]:
        dut._log.error(line)
    assert not errors, f"{len(errors)} mismatches in {len(edges)} cycles"

    tally = dict.fromkeys(CASES, 0)
    for result in results:
        if result is not None:
            for case in result[3]:
                tally[case] += 1
    dut._log.info(f"{len(edges)} cycles, cases: { {k: v for k, v in tally.items() if v} }")
    return tally


def need(tally, *cases):
    missing = [case for case in cases if tally[case] == 0]
    assert not missing, f"cases not reached: {missing}"


# DIRECTED CASES

@cocotb.test()
async def test_sorting(dut):
    """Order by pt with ties in arrival order, pt 0 and 0xFFFF, and a full sorter."""
    p = Plan(seed=31)
    p.event(0, [1, 2, 3, 4, 5, 6], 8, pts=[5, 0, 5, 0xFFFF, 0, 5])
    p.event(80, [81, 83, 85], 86, pts=[0, 0, 0])
    p.event(160, [], 161)
    p.event(240, list(range(241, 241 + 64)), 306, pts=[7] * 64)
    p.event(320, list(range(321, 321 + 70)), 392, pts=[7] * 64 + [6, 7, 8, 7, 0xFFFF, 0])
    p.event(400, list(range(401, 401 + 70)), 472, pts=list(range(70)))
    p.event(480, list(range(481, 481 + 70)), 552, pts=list(range(70, 0, -1)))
    p.event(560, list(range(561, 561 + 70)), 632,
            pts=[p.rng.choice([0, 1, 2, 0xFFFE, 0xFFFF]) for _ in range(70)])
    p.event(640, list(range(641, 641 + 30)), 680, complete=False)
    p.event(720, [721, 722], 723)
    tally = await run_plan(dut, p)
    need(tally, "full_drop", "full_push", "close_search", "incomplete_empties")
    for case in ("close_held", "cand_blocks", "blocked_cand"):
        assert tally[case] == 0, f"{case} in the sorting test"


@cocotb.test()
async def test_held_events(dut):
    """A held event handed off or dropped at the edge a candidate or a close arrives."""
    p = Plan(seed=32)

    # held A is handed off at the edge B's first candidate arrives
    p.event(0, [1, 2, 3], 5)
    p.search_busy(0, 20)
    p.event(15, [19, 20, 25], 30)

    # held C is handed off at age 74, and held D at age 75 is dropped
    p.search_busy(100, 173)
    p.event(100, [101, 102], 170)
    p.search_busy(300, 374)
    p.event(300, [301], 370)

    # held E is handed off at the edge F closes, so F is held
    p.search_busy(400, 470)
    p.event(400, [401, 402], 410)
    p.event(411, [], 469)

    # held G is dropped at the edge H closes, so H is handed off and the drop waits an edge
    p.search_busy(600, 698)
    p.event(600, [601, 602], 660)
    p.event(661, [], 697)

    # held I is dropped at the edge a candidate of J arrives
    p.search_busy(800, 900)
    p.event(800, [801], 865)
    p.event(870, [899, 900], 905)
    tally = await run_plan(dut, p)
    need(tally, "handoff_with_cand", "age_at_limit", "age_over_limit", "held_at_handoff",
         "handoff_with_close", "drop_with_close", "drop_then_search", "drop_with_cand")


@cocotb.test()
async def test_overruns(dut):
    """Blocked events, closes that meet a held event, incomplete closes and a full queue."""
    p = Plan(seed=33)

    # K is held, L loses a candidate and is blocked, even after K is handed off
    p.search_busy(0, 40)
    p.event(0, [1, 2], 5)
    p.event(6, [7, 41, 42], 45)

    # M is held and N, with no candidates, closes while it is held
    p.search_busy(200, 260)
    p.event(200, [201], 203)
    p.event(204, [], 206)
    p.event(207, [], 208, complete=False)

    # an incomplete close while held leaves the cells
    p.search_busy(300, 360)
    p.event(300, [301, 302], 304)
    p.event(305, [], 320, complete=False)

    # queue full: the event is dropped and the cells emptied, or kept while held
    p.event(400, [401, 402, 403], 405)
    p.queue_full(405 + BEAT_LATENCY)
    p.search_busy(500, 560)
    p.event(500, [501], 503)
    p.event(504, [], 506)
    p.queue_full(506 + BEAT_LATENCY)

    # a blocked event that finds the queue full is counted once
    p.search_busy(600, 660)
    p.event(600, [601], 603)
    p.event(604, [605], 607)
    p.queue_full(607 + BEAT_LATENCY)

    # an age drop and a blocked close at one edge
    p.search_busy(700, 779)
    p.event(700, [701], 760)
    p.event(761, [762], 778)
    tally = await run_plan(dut, p)
    need(tally, "cand_blocks", "blocked_cand", "blocked_overrun", "held_overrun",
         "incomplete_holding", "queue_full", "queue_full_holding", "two_overruns")


@cocotb.test()
async def test_reset(dut):
    """A reset clears the cells, a held event and a blocked event."""
    p = Plan(seed=34)
    p.search_busy(0, 40)
    p.event(0, [1, 2, 3], 5)
    p.event(6, [7, 8], 20)
    p.reset(12)
    p.event(30, [31, 32], 34)
    p.search_busy(50, 200)
    p.event(50, [51], 53)
    p.reset(60, count=1)
    p.event(61, [62, 63], 64)
    p.event(70, [71], 75)
    await run_plan(dut, p)


# RANDOM STREAMS

def slotted_stream(plan, rng, start, slots):
    """One event per 72-edge slot, every word inside its slot."""
    slot = start
    for _ in range(slots):
        if rng.random() < 0.1:
            header = slot
            close = slot + 71
            count = rng.randrange(MAX_CANDS + 1, close - header)
        else:
            header = slot + rng.randrange(0, 20)
            close = rng.randrange(header + 1, slot + 72)
            count = rng.randrange(0, close - header)
        words = sorted(rng.sample(range(header + 1, close), count))
        plan.event(header, words, close, complete=rng.random() < 0.9)
        slot += 72 + rng.choice([0, 0, 1, rng.randrange(30)])
    return slot


def dense_stream(plan, rng, start, events):
    """Events with no slots: back to back, cut by headers and timeouts."""
    edge = start
    for _ in range(events):
        header = edge
        style = rng.random()
        if style < 0.7:
            close = header + rng.choice([1, 2, 3, rng.randrange(1, 73), rng.randrange(60, 73)])
            complete = True
            edge = close + rng.choice([1, 1, 2, rng.randrange(1, 20)])
        elif style < 0.9:
            close = header + rng.randrange(1, 73)
            complete = False
            edge = close
        else:
            close = header + 72
            complete = False
            edge = close + rng.randrange(1, 5)
        rate = rng.choice([0.0, 0.1, 0.5, 1.0])
        words = [w for w in range(header + 1, close) if rng.random() < rate]
        pts = [rng.choice([0, 3, 3, 3, 0xFFFF, rng.getrandbits(16)]) for _ in words]
        plan.event(header, words, close, complete, pts=pts)
    return edge


@cocotb.test()
async def test_slotted_streams(dut):
    """Slotted input never drops, blocks or holds past the start limit, and never fills the queue."""
    rng = random.Random(35)
    p = Plan(seed=36)
    slotted_stream(p, rng, 0, 250)
    tally = await run_plan(dut, p)
    for case in ("age_over_limit", "queue_full", "blocked_overrun", "held_overrun",
                 "cand_blocks", "blocked_cand", "incomplete_holding"):
        assert tally[case] == 0, f"{case} on a slotted stream"
    need(tally, "close_search", "close_held", "full_push")


@cocotb.test()
async def test_dense_streams(dut):
    """Unslotted streams with the search and queue of the block."""
    rng = random.Random(37)
    p = Plan(seed=38)
    dense_stream(p, rng, 0, 600)
    tally = await run_plan(dut, p)
    need(tally, "age_over_limit", "queue_full", "blocked_overrun", "held_overrun", "cand_blocks",
         "blocked_cand", "handoff_with_cand", "held_at_handoff")


@cocotb.test()
async def test_random_environment(dut):
    """Dense and slotted streams against a search of random length and a random full queue."""
    rng = random.Random(39)
    p = Plan(seed=40, random_mode=True)
    edge = 0
    for round_index in range(12):
        edge = dense_stream(p, rng, edge, 80) + 3
        edge = slotted_stream(p, rng, edge, 20) + 3
        if round_index % 4 == 3:
            p.reset(edge, count=rng.randrange(1, 3))
            edge += 4
    tally = await run_plan(dut, p)
    need(tally, *CASES)
