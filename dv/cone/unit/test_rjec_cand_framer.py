import random
import zlib

import cocotb
from cocotb.triggers import FallingEdge

from cone.unit import cone_front_packing as fmt
from cone.unit.cone_front_bench import all_known, read_bits, start_clock, start_watchdog

BEAT_LATENCY = 2
FAULT_LATENCY = 3
SLOT_CYCLES = 72
MAX_CANDS = 64
COUNT_MAX = 127
TIME_MODULUS = 256


# WORD FORMATS

def header_word(bx=0, event_number=0, rho=0, vertices=0, reserved=0, kind=fmt.KIND_HEADER):
    return fmt.HEADER_WORD.pack(kind=kind, reserved=reserved, bx=bx, event_number=event_number,
                                rho=rho, vertices=vertices)


def cand_word(pt=0, eta=0, phi=0, pid=0, z0=0, weight=0, reserved=0, kind=fmt.KIND_CAND):
    return fmt.CAND_WORD.pack(kind=kind, reserved=reserved, weight=weight, z0=z0, pid=pid,
                              phi=phi, eta=eta, pt=pt)


def trailer_word(count=0, crc=0, reserved=0, kind=fmt.KIND_TRAILER):
    return fmt.TRAILER_WORD.pack(kind=kind, reserved=reserved, count=count, crc=crc)


def classify(valid, word, last):
    """Returns header, cand or trailer for a well-formed word, None otherwise."""
    if not valid:
        return None
    kind = word >> 62
    if (kind == fmt.KIND_TRAILER) != bool(last):
        return None
    if kind == fmt.KIND_HEADER:
        ok = fmt.HEADER_WORD.unpack(word)["reserved"] == 0
        return "header" if ok else None
    if kind == fmt.KIND_CAND:
        fields = fmt.CAND_WORD.unpack(word)
        ok = fields["reserved"] == 0 and fields["pid"] <= 4
        return "cand" if ok else None
    if kind == fmt.KIND_TRAILER:
        ok = fmt.TRAILER_WORD.unpack(word)["reserved"] == 0
        return "trailer" if ok else None
    return None


def word_bytes(word):
    return word.to_bytes(8, "little")


# STIMULUS

class Cycle:
    """Inputs as they stand just before one rising edge."""

    __slots__ = ("rst", "valid", "data", "last")

    def __init__(self, rst, valid, data, last):
        self.rst = rst
        self.valid = valid
        self.data = data
        self.last = last


class Stream:
    """Cycle list, with the source's own view of the open event for good trailers."""

    def __init__(self, seed):
        self.rng = random.Random(seed)
        self.cycles = []
        self.event_words = []
        self.cands_sent = 0
        self.reset(2)

    def add(self, valid, data=0, last=0, rst=1):
        if not valid:
            data = self.rng.getrandbits(64)
            last = self.rng.getrandbits(1)
        self.cycles.append(Cycle(rst, valid, data, last))

    def idle(self, count=1):
        for _ in range(count):
            self.add(0)

    def reset(self, count=1):
        for _ in range(count):
            self.add(self.rng.getrandbits(1), self.rng.getrandbits(64), rst=0)
        self.event_words = []
        self.cands_sent = 0

    def word(self, data, last=0):
        kind = classify(1, data, last)
        if kind == "header":
            self.event_words = []
            self.cands_sent = 0
        elif kind == "cand":
            self.cands_sent += 1
        if kind != "trailer":
            self.event_words.append(data)
        self.add(1, data, last)

    def header(self, last=0, **fields):
        fields.setdefault("bx", self.rng.getrandbits(12))
        fields.setdefault("event_number", self.rng.getrandbits(24))
        fields.setdefault("rho", self.rng.getrandbits(12))
        fields.setdefault("vertices", self.rng.getrandbits(8))
        self.word(header_word(**fields), last)

    def cand(self, last=0, **fields):
        fields.setdefault("pt", self.rng.getrandbits(16))
        fields.setdefault("eta", self.rng.randrange(-1024, 1024))
        fields.setdefault("phi", self.rng.getrandbits(10))
        fields.setdefault("pid", self.rng.randrange(5))
        fields.setdefault("z0", self.rng.getrandbits(10))
        fields.setdefault("weight", self.rng.getrandbits(8))
        self.word(cand_word(**fields), last)

    def cands(self, count, **fields):
        for _ in range(count):
            self.cand(**fields)

    def good_crc(self):
        return zlib.crc32(b"".join(word_bytes(w) for w in self.event_words))

    def trailer(self, count=None, crc=None, last=1, **fields):
        if count is None:
            count = self.cands_sent
        if crc is None:
            crc = self.good_crc()
        self.word(trailer_word(count=count, crc=crc, **fields), last)
        self.event_words = []
        self.cands_sent = 0

    def event(self, cands, trailer=True, **header_fields):
        self.header(**header_fields)
        self.cands(cands)
        if trailer:
            self.trailer()


# REFERENCE MODEL

class FramerModel:
    """Framing rules of the interface specification, one working edge per step."""

    def __init__(self):
        self.reset()

    def reset(self):
        self.open = False
        self.cycle = 0

    def open_event(self, word):
        header = fmt.HEADER_WORD.unpack(word)
        self.open = True
        self.age = 0
        self.header = {name: header[name] for name in ("bx", "event_number", "rho", "vertices")}
        self.header_time = self.cycle
        self.received = 0
        self.over_length = False
        self.crc_data = bytearray(word_bytes(word))

    def close_event(self, faults, complete, length=False, crc=False):
        info = dict(self.header)
        info["header_time"] = self.header_time
        info["cand_count"] = self.received
        info["flags"] = {"crc": int(crc), "length": int(length),
                         "over_length": int(self.over_length)}
        faults["missing_trailer"] |= not complete
        faults["length"] |= length
        faults["crc"] |= crc
        self.open = False
        return (int(complete), int(not complete), info)

    def receive(self, word, faults):
        before = self.received
        self.received = min(before + 1, COUNT_MAX)
        if before >= MAX_CANDS and not self.over_length:
            self.over_length = True
            faults["over_length"] = 1
        fields = fmt.CAND_WORD.unpack(word, signed=("eta",))
        return {name: fields[name] for name in ("pid", "phi", "eta", "pt")}

    def step(self, valid, word, last):
        """Returns (opened, cand, close, faults) for the word sampled at this edge."""
        self.cycle = (self.cycle + 1) % TIME_MODULUS
        faults = dict.fromkeys(fmt.FAULT_NAMES, 0)
        cand = close = None
        kind = classify(valid, word, last)

        if self.open:
            self.age += 1
            if self.age >= SLOT_CYCLES and kind not in ("header", "trailer"):
                close = self.close_event(faults, complete=False)

        if self.open:
            if kind == "header":
                close = self.close_event(faults, complete=False)
            elif kind == "trailer":
                fields = fmt.TRAILER_WORD.unpack(word)
                length = fields["count"] != self.received
                crc = fields["crc"] != zlib.crc32(bytes(self.crc_data))
                close = self.close_event(faults, complete=True, length=length, crc=crc)
            else:
                if valid:
                    self.crc_data += word_bytes(word)
                if kind == "cand":
                    cand = self.receive(word, faults)
                elif valid:
                    faults["stray"] = 1
        elif valid and kind != "header":
            faults["stray"] = 1

        if kind == "header":
            self.open_event(word)
        return kind == "header", cand, close, faults


def expected_trace(cycles):
    """Expected outputs read just before each edge, from the model and the pipeline depths."""
    model = FramerModel()
    results = []
    cycle_after = []
    for cycle in cycles:
        if cycle.rst:
            results.append(model.step(cycle.valid, cycle.data, cycle.last))
        else:
            model.reset()
            results.append(None)
        cycle_after.append(model.cycle)

    def survives(t, j):
        return t >= 0 and results[t] is not None and all(c.rst for c in cycles[t + 1:j])

    trace = [None]
    for j in range(1, len(cycles)):
        beat_from = j - BEAT_LATENCY
        fault_from = j - FAULT_LATENCY
        opened = False
        cand = close = None
        faults = dict.fromkeys(fmt.FAULT_NAMES, 0)
        if survives(beat_from, j):
            opened, cand, close, _ = results[beat_from]
        if survives(fault_from, j):
            faults = results[fault_from][3]
        trace.append((opened, cand, close, faults, cycle_after[j - 1]))
    return trace


# TESTBENCH

def compare(index, expected, dut):
    opened, cand, close, faults, cycle = expected
    errors = []

    value, known = read_bits(dut.open_o)
    if not known:
        errors.append("open_o unknown")
    elif value != opened:
        errors.append(f"open_o {value}, expected {int(opened)}")

    beat, known = read_bits(dut.cand_o)
    fields = fmt.CAND_BEAT.unpack(beat)
    if not known >> (fmt.CAND_BEAT.width - 1):
        errors.append("cand_o.valid unknown")
    elif cand is None and fields["valid"]:
        errors.append(f"unexpected candidate {fmt.unpack_cand(fields['cand'])}")
    elif cand is not None:
        if not fields["valid"]:
            errors.append(f"missing candidate {cand}")
        elif not all_known(dut.cand_o, (1 << fmt.CAND_BEAT.width) - 1):
            errors.append("candidate fields unknown")
        elif fields["cand"] != fmt.pack_cand(cand):
            errors.append(f"candidate {fmt.unpack_cand(fields['cand'])}, expected {cand}")

    beat, known = read_bits(dut.close_o)
    fields = fmt.CLOSE_BEAT.unpack(beat)
    kinds = fmt.CLOSE_BEAT.unpack(known)
    want_kinds = (close[0], close[1]) if close else (0, 0)
    if not (kinds["complete"] and kinds["incomplete"]):
        errors.append("close_o kind unknown")
    elif (fields["complete"], fields["incomplete"]) != want_kinds:
        errors.append(f"close kind {fields['complete']}{fields['incomplete']}, "
                      f"expected {want_kinds[0]}{want_kinds[1]}")
    elif close is not None:
        if kinds["event_info"] != (1 << fmt.CONTEXT.width) - 1:
            errors.append("close context unknown")
        elif fields["event_info"] != fmt.pack_context(close[2]):
            errors.append(f"close context {fmt.unpack_context(fields['event_info'])}, "
                          f"expected {close[2]}")

    value, known = read_bits(dut.faults_o)
    want = fmt.FAULTS.pack(**faults)
    if known != (1 << fmt.FAULTS.width) - 1:
        errors.append("faults unknown")
    elif value != want:
        errors.append(f"faults {fmt.FAULTS.unpack(value)}, expected {faults}")

    value, known = read_bits(dut.cycle_o)
    if known != 0xFF:
        errors.append("cycle_o unknown")
    elif value != cycle:
        errors.append(f"cycle_o {value}, expected {cycle}")
    return [f"read before edge {index}: {e}" for e in errors]


def drive(dut, cycle):
    dut.rst_ni.value = cycle.rst
    dut.valid_i.value = cycle.valid
    dut.data_i.value = cycle.data
    dut.last_i.value = cycle.last


def tally_trace(tally, trace):
    for expected in trace[1:]:
        opened, cand, close, faults, _ = expected
        tally["opens"] += opened
        tally["cands"] += cand is not None
        if close is not None:
            tally["complete" if close[0] else "incomplete"] += 1
            for name, value in close[2]["flags"].items():
                tally[f"flag_{name}"] += value
        for name, value in faults.items():
            tally[name] += value


async def run_stream(dut, stream):
    """Drives the stream and checks every output before every edge against the model."""
    stream.idle(FAULT_LATENCY + 2)
    cycles = stream.cycles
    trace = expected_trace(cycles)
    assert len(dut.cand_o) == fmt.CAND_BEAT.width
    assert len(dut.close_o) == fmt.CLOSE_BEAT.width
    assert len(dut.faults_o) == fmt.FAULTS.width

    clock = await start_clock(dut, lambda: drive(dut, cycles[0]))
    guard = start_watchdog(dut, len(cycles) + 16)

    # Inputs change and outputs are read at the falling edge, so what is read
    # there is what the next rising edge samples.
    errors = []
    for index, cycle in enumerate(cycles):
        await FallingEdge(dut.clk_i)
        if trace[index] is not None:
            errors += compare(index, trace[index], dut)
        drive(dut, cycle)
    guard.cancel()
    clock.stop()

    for line in errors[:20]:
        dut._log.error(line)
    assert not errors, f"{len(errors)} mismatches in {len(cycles)} cycles"
    tally = dict.fromkeys(["opens", "cands", "complete", "incomplete", "flag_crc",
                           "flag_length", "flag_over_length", *fmt.FAULT_NAMES], 0)
    tally_trace(tally, trace)
    dut._log.info(f"{len(cycles)} cycles: {tally}")
    return tally


# DIRECTED CASES

@cocotb.test()
async def test_clean_events(dut):
    """Well-formed events of 0 to 64 candidates, back to back and with idle cycles inside."""
    s = Stream(seed=11)
    for cands in (0, 1, 5, 64, 12):
        s.event(cands)
        s.idle(2)
    s.event(3)
    s.event(0)
    s.event(0)
    s.header()
    s.cand(pt=0)
    s.idle(3)
    s.cand(pt=0xFFFF, pid=4)
    s.idle(1)
    s.cand(eta=-1024, phi=1023, pid=3)
    s.cand(eta=1023, phi=0, pid=1)
    s.idle(5)
    s.trailer()
    tally = await run_stream(dut, s)
    assert tally["opens"] == 9
    assert tally["complete"] == 9 and tally["incomplete"] == 0
    assert sum(tally[name] for name in fmt.FAULT_NAMES) == 0


@cocotb.test()
async def test_fault_classes(dut):
    """Stray words outside and inside events, length and CRC errors, and header closes."""
    s = Stream(seed=12)

    # stray words outside an event
    s.cand()
    s.trailer(count=0, crc=0)
    s.word(0x0123_4567_89AB_CDEF & ((1 << 62) - 1))
    s.word(header_word(reserved=1))
    s.word(header_word(), last=1)
    s.idle(2)

    # malformed words inside an event stay in the CRC
    s.header()
    s.cands(2)
    s.word(0)
    s.word(cand_word(reserved=8))
    s.word(cand_word(pid=5))
    s.word(cand_word(pid=7))
    s.word(header_word(reserved=0x20))
    s.word(trailer_word(count=2), last=0)
    s.word(trailer_word(reserved=1), last=1)
    s.word(cand_word(), last=1)
    s.cands(1)
    s.trailer()
    s.idle(2)

    # length, CRC and both
    s.header()
    s.cands(3)
    s.trailer(count=4)
    s.header()
    s.cands(3)
    s.trailer(crc=0xDEADBEEF)
    s.header()
    s.cands(3)
    s.trailer(count=1, crc=1)

    # header closes, also of an empty event and two edges apart
    s.header()
    s.cands(4)
    s.header()
    s.header()
    s.idle(1)
    s.header()
    s.cands(2)
    s.trailer()
    s.trailer()
    tally = await run_stream(dut, s)
    assert tally["stray"] == 14
    assert tally["length"] == 2 and tally["crc"] == 2
    assert tally["missing_trailer"] == 3
    assert tally["opens"] == 8


@cocotb.test()
async def test_over_length(dut):
    """The 65th candidate flags the event once, and every candidate still goes to the sorter."""
    s = Stream(seed=13)
    s.event(64)
    s.event(65)
    s.header()
    s.cands(70)
    s.trailer(count=64)
    s.header()
    s.cands(30)
    s.word(0)
    s.cands(40)
    s.header()
    s.event(66)
    tally = await run_stream(dut, s)
    assert tally["over_length"] == 4
    assert tally["flag_over_length"] == 4


@cocotb.test()
async def test_timeout(dut):
    """Closes at age 72 and the words that meet the timeout edge."""
    s = Stream(seed=14)

    # idle timeout, then a late trailer is stray
    s.header()
    s.cands(3)
    s.idle(SLOT_CYCLES - 3)
    s.trailer()
    s.idle(3)

    # a candidate at age 71 is received and one at age 72 is stray
    s.header()
    s.cands(SLOT_CYCLES - 1)
    s.cand()
    s.idle(2)

    # a good trailer at age 72 wins over the timeout
    s.header()
    s.cands(10)
    s.idle(SLOT_CYCLES - 11)
    s.trailer()

    # a good header at age 72 closes the event and opens its own
    s.header()
    s.idle(SLOT_CYCLES - 1)
    s.header()
    s.cands(2)
    s.trailer()

    # a malformed word at age 72 is stray and not part of any event
    s.header()
    s.idle(SLOT_CYCLES - 1)
    s.word(cand_word(pid=6))
    s.header()
    s.trailer()

    # a trailer without TLAST at age 72
    s.header()
    s.cands(1)
    s.idle(SLOT_CYCLES - 2)
    s.word(trailer_word(count=1), last=0)
    s.idle(1)

    # a header right after a timeout
    s.header()
    s.idle(SLOT_CYCLES)
    s.header()
    s.trailer()
    tally = await run_stream(dut, s)
    assert tally["missing_trailer"] == 6
    assert tally["stray"] == 4


@cocotb.test()
async def test_reset(dut):
    """A reset inside an event leaves the rest stray, and a header right after release opens."""
    s = Stream(seed=15)
    s.header()
    s.cands(4)
    s.reset(1)
    s.cands(3)
    s.trailer(count=7)
    s.idle(2)

    # pulses and beats still in the pipeline are lost
    s.header()
    s.cands(2)
    s.cand(pid=7)
    s.trailer()
    s.reset(2)
    s.header()
    s.cands(2)
    s.trailer()
    s.word(0)
    s.reset(1)
    s.header()
    s.trailer()
    s.idle(1)
    s.word(0)
    s.idle(1)
    s.reset(1)
    s.idle(3)
    tally = await run_stream(dut, s)
    assert tally["complete"] == 2


# RANDOM STREAMS

def random_word(rng):
    choice = rng.random()
    if choice < 0.3:
        return cand_word(pid=rng.randrange(5, 8)), 0
    if choice < 0.5:
        return cand_word(reserved=rng.randrange(1, 16)), rng.getrandbits(1)
    if choice < 0.6:
        return header_word(reserved=rng.randrange(1, 64)), 0
    if choice < 0.7:
        return trailer_word(), 0
    if choice < 0.8:
        return header_word(), 1
    return rng.getrandbits(64), rng.getrandbits(1)


def random_event(s, rng):
    """One event of random length and content, possibly cut short or malformed."""
    s.header()
    cands = rng.choice([0, 1, 3, 20, 63, 64, 65, 66, 70, rng.randrange(72)])
    others = rng.choice([0, 0, 1, rng.randrange(8)])
    words = ["cand"] * cands + ["other"] * min(others, 71 - cands)
    rng.shuffle(words)
    for word in words:
        if word == "cand":
            s.cand(pt=rng.choice([0, 1, 0xFFFF, rng.getrandbits(16)]))
        elif rng.random() < 0.5:
            s.idle(1)
        else:
            data, last = random_word(rng)
            s.word(data, last)
    end = rng.random()
    if end < 0.6:
        s.trailer()
    elif end < 0.7:
        s.trailer(count=rng.getrandbits(7))
    elif end < 0.8:
        s.trailer(crc=rng.getrandbits(32))
    elif end < 0.9:
        s.idle(rng.randrange(60, 80))
    # else the next header closes it


@cocotb.test()
async def test_random_streams(dut):
    """Random events with faults, gaps and the odd reset, long enough to wrap the cycle count."""
    rng = random.Random(16)
    s = Stream(seed=17)
    while len(s.cycles) < 20000:
        r = rng.random()
        if r < 0.75:
            random_event(s, rng)
        elif r < 0.9:
            data, last = random_word(rng)
            s.word(data, last)
        elif r < 0.99:
            s.idle(rng.randrange(1, 10))
        else:
            s.reset(rng.randrange(1, 3))
    tally = await run_stream(dut, s)
    for name in ("opens", "complete", "incomplete", *fmt.FAULT_NAMES):
        assert tally[name] > 10, f"too few {name} in the random stream"
