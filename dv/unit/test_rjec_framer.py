import copy
import random
import zlib

import cocotb
from cocotb.clock import Clock
from cocotb.handle import Immediate
from cocotb.triggers import FallingEdge, RisingEdge, Timer

import packing

LATENCY = 2
MAX_JETS = 64
COUNT_MAX = 127
AGE_MAX = 255
CLOCK_NS = 2

KIND_JET = 1
KIND_HEADER = 2
KIND_TRAILER = 3

EVENT_NAMES = [name for name, _, _ in packing.FRAMER_EVENTS.fields]
BEAT_SIDE_FIELDS = [name for name, _, _ in packing.BEAT.fields
                    if name not in ("valid", "is_end", "payload")]


# WORD FORMATS

def header_word(bx=0, event_number=0, rho=0, vertices=0, reserved=0, kind=KIND_HEADER):
    return packing.HEADER_WORD.pack(kind=kind, reserved=reserved, bx=bx,
                                    event_number=event_number, rho=rho, vertices=vertices)


def jet_word(pt=0, eta=0, phi=0, area=0, quality=0, reserved=0, kind=KIND_JET):
    return packing.JET_WORD.pack(kind=kind, reserved=reserved, quality=quality, area=area,
                                 phi=phi, eta=eta, pt=pt)


def trailer_word(jet_count=0, crc=0, reserved=0, kind=KIND_TRAILER):
    return packing.TRAILER_WORD.pack(kind=kind, reserved=reserved, jet_count=jet_count, crc=crc)


def word_kind(word):
    return word >> 62


def reserved_clear(word):
    kind = word_kind(word)
    if kind == KIND_HEADER:
        return packing.HEADER_WORD.unpack(word)["reserved"] == 0
    if kind == KIND_JET:
        return packing.JET_WORD.unpack(word)["reserved"] == 0
    if kind == KIND_TRAILER:
        return packing.TRAILER_WORD.unpack(word)["reserved"] == 0
    return False


def classify(valid, word, last):
    """Returns header, jet or trailer for a well-formed word, None otherwise."""
    if not valid or not reserved_clear(word):
        return None
    kind = word_kind(word)
    if (kind == KIND_TRAILER) != bool(last):
        return None
    return {KIND_HEADER: "header", KIND_JET: "jet", KIND_TRAILER: "trailer"}[kind]


def word_bytes(word):
    return word.to_bytes(8, "little")


# STIMULUS

class Cycle:
    """Inputs as they stand just before one rising edge."""

    __slots__ = ("rst", "valid", "data", "last", "run", "timeout", "rho_limit", "edge_low",
                 "edge_high")

    def __init__(self, rst, valid, data, last, run, timeout, rho_limit, edge_low, edge_high):
        self.rst = rst
        self.valid = valid
        self.data = data
        self.last = last
        self.run = run
        self.timeout = timeout
        self.rho_limit = rho_limit
        self.edge_low = edge_low
        self.edge_high = edge_high


class Stream:
    """Cycle list with the source's own view of the event, for good trailers."""

    def __init__(self, seed=1, run=1, timeout=80, rho_limit=1024, edge_low=-1024, edge_high=1024):
        self.rng = random.Random(seed)
        self.cycles = []
        self.run = run
        self.timeout = timeout
        self.rho_limit = rho_limit
        self.edge_low = edge_low
        self.edge_high = edge_high
        self.event_words = []
        self.jets_sent = 0
        self.reset(2)

    def __len__(self):
        return len(self.cycles)

    def add(self, valid, data=0, last=0, rst=1):
        if not valid:
            data = self.rng.getrandbits(64)
            last = self.rng.getrandbits(1)
        self.cycles.append(Cycle(rst, valid, data, last, self.run, self.timeout, self.rho_limit,
                                 self.edge_low, self.edge_high))

    def idle(self, count=1):
        for _ in range(count):
            self.add(0)

    def reset(self, count=1):
        for _ in range(count):
            self.add(0, rst=0)
        self.event_words = []
        self.jets_sent = 0

    def word(self, data, last=0):
        kind = classify(1, data, last)
        if kind == "header":
            self.event_words = []
            self.jets_sent = 0
        elif kind == "jet":
            self.jets_sent += 1
        if kind != "trailer":
            self.event_words.append(data)
        self.add(1, data, last)

    def header(self, last=0, **fields):
        fields.setdefault("bx", self.rng.getrandbits(12))
        fields.setdefault("event_number", self.rng.getrandbits(24))
        fields.setdefault("rho", self.rng.randrange(0, 1024))
        fields.setdefault("vertices", self.rng.getrandbits(8))
        self.word(header_word(**fields), last)

    def jet(self, last=0, **fields):
        fields.setdefault("pt", self.rng.getrandbits(16))
        fields.setdefault("eta", self.rng.randrange(-1024, 1024))
        fields.setdefault("phi", self.rng.getrandbits(10))
        fields.setdefault("area", self.rng.getrandbits(8))
        fields.setdefault("quality", self.rng.getrandbits(8))
        self.word(jet_word(**fields), last)

    def jets(self, count, **fields):
        for _ in range(count):
            self.jet(**fields)

    def good_crc(self):
        return zlib.crc32(b"".join(word_bytes(w) for w in self.event_words))

    def trailer(self, jet_count=None, crc=None, last=1, **fields):
        if jet_count is None:
            jet_count = min(self.jets_sent, COUNT_MAX)
        if crc is None:
            crc = self.good_crc()
        self.word(trailer_word(jet_count=jet_count, crc=crc, **fields), last)
        self.event_words = []
        self.jets_sent = 0

    def event(self, jet_count, trailer=True, **header_fields):
        self.header(**header_fields)
        self.jets(jet_count)
        if trailer:
            self.trailer()


# REFERENCE MODEL

def eta_clamp(eta, edge_low, edge_high):
    if eta < edge_low:
        return edge_low & 0x7FF, True
    if eta >= edge_high:
        return (edge_high - 1) & 0x7FF, True
    return eta & 0x7FF, False


class FramerModel:
    """The framer rules of the interface specification, one sample edge per step."""

    def __init__(self):
        self.reset()

    def reset(self):
        self.open = False
        self.run = False
        self.age = 0

    def open_event(self, cycle, header, pulses):
        self.open = True
        self.run = bool(cycle.run)
        self.age = 0
        self.bx = header["bx"]
        self.event_number = header["event_number"]
        self.bad_rho = header["rho"] > cycle.rho_limit
        self.rho = cycle.rho_limit if self.bad_rho else header["rho"]
        self.vertices = header["vertices"]
        self.received = 0
        self.forwarded = 0
        self.over_length = False
        self.eta_range = False
        self.crc_data = bytearray(word_bytes(cycle.data))
        if self.bad_rho:
            pulses["bad_rho"] = 1

    def close_event(self, pulses, missing=False, length=False, crc=False):
        flags = packing.EVENT_FLAGS.pack(
            config_event=not self.run, eta_range=self.eta_range, bad_rho=self.bad_rho, crc=crc,
            length=length, over_length=self.over_length, missing_trailer=missing)
        payload = packing.END_PAYLOAD.pack(
            pad=0, bx=self.bx, event_number=self.event_number, rho=self.rho,
            vertices=self.vertices, jets_received=self.received, jets_forwarded=self.forwarded,
            flags=flags)
        pulses["event_closed"] = 1
        pulses["missing_trailer"] |= missing
        pulses["length"] |= length
        pulses["crc"] |= crc
        run_beat = self.run
        self.open = False
        return (1, payload), run_beat

    def step(self, cycle, edge_low, edge_high):
        """Returns (beat, pulses, run_beat) for the word sampled at this edge."""
        pulses = dict.fromkeys(EVENT_NAMES, 0)
        beat = None
        run_beat = False
        kind = classify(cycle.valid, cycle.data, cycle.last)

        if self.open:
            self.age = min(self.age + 1, AGE_MAX)
            if cycle.timeout != 0 and self.age >= cycle.timeout and kind not in ("header",
                                                                                 "trailer"):
                beat, run_beat = self.close_event(pulses, missing=True)

        if self.open:
            if kind == "header":
                beat, run_beat = self.close_event(pulses, missing=True)
            elif kind == "trailer":
                fields = packing.TRAILER_WORD.unpack(cycle.data)
                length = fields["jet_count"] != self.received
                crc = fields["crc"] != zlib.crc32(bytes(self.crc_data))
                beat, run_beat = self.close_event(pulses, length=length, crc=crc)
            else:
                if cycle.valid:
                    self.crc_data += word_bytes(cycle.data)
                if kind == "jet":
                    beat, run_beat = self.receive_jet(cycle, edge_low, edge_high, pulses)
                elif cycle.valid:
                    pulses["stray"] = 1
        elif cycle.valid and kind != "header":
            pulses["stray"] = 1

        if kind == "header":
            self.open_event(cycle, packing.HEADER_WORD.unpack(cycle.data), pulses)
        return beat, pulses, run_beat

    def receive_jet(self, cycle, edge_low, edge_high, pulses):
        before = self.received
        self.received = min(before + 1, COUNT_MAX)
        if before >= MAX_JETS:
            if not self.over_length:
                self.over_length = True
                pulses["over_length"] = 1
            return None, False
        if not self.run:
            return None, False
        fields = packing.JET_WORD.unpack(cycle.data, signed=("eta",))
        eta, clamped = eta_clamp(fields["eta"], edge_low, edge_high)
        if clamped:
            self.eta_range = True
            pulses["eta_range"] = 1
        payload = packing.JET_PAYLOAD.pack(
            bx=self.bx, rho=self.rho, index=self.forwarded, eta_clamped=clamped,
            saturated=fields["pt"] == 0xFFFF, quality=fields["quality"], area=fields["area"],
            phi=fields["phi"], eta=eta, pt=fields["pt"])
        self.forwarded += 1
        return (0, payload), True


def expected_trace(cycles):
    """Expected outputs in the cycle that ends with each edge, None where unchecked.

    The edges are taken as they stand before the edge after the word's own, which is when
    the clamp is evaluated.
    """
    count = len(cycles)
    model = FramerModel()
    results = [None] * count
    open_after = [False] * count
    run_open_after = [False] * count
    for t, cycle in enumerate(cycles):
        lost = t + 1 < count and not cycles[t + 1].rst
        edges = cycles[t + 1] if t + 1 < count else cycle
        if not cycle.rst:
            model.reset()
        elif not lost:
            results[t] = model.step(cycle, edges.edge_low, edges.edge_high)
        open_after[t] = model.open
        run_open_after[t] = model.open and model.run
        # A word cut by reset still shows in the open flag before the reset lands.
        if cycle.rst and lost:
            probe = copy.deepcopy(model)
            probe.step(cycle, edges.edge_low, edges.edge_high)
            open_after[t] = probe.open

    trace = [None]
    for j in range(1, count):
        before = cycles[j - 1]
        result = results[j - LATENCY] if j >= LATENCY else None
        if result is None:
            beat, pulses, run_beat = None, 0, False
        else:
            beat, pulse_map, run_beat = result
            pulses = packing.FRAMER_EVENTS.pack(**pulse_map)
        if before.rst:
            # The open flag follows the word sampled at edge j - 1 at once. The
            # run-mode flag still shows the event through its closing word.
            run_open = run_open_after[j - 2] if j >= 2 else False
            header = classify(before.valid, before.data, before.last) == "header"
            event_open = open_after[j - 1]
            run_event_open = run_open or (header and bool(before.run))
        else:
            event_open = run_event_open = False
        trace.append((beat, pulses, int(run_beat), int(event_open), int(run_event_open)))
    return trace


# TESTBENCH

def read_bits(handle):
    """Returns (value, mask of known bits)."""
    text = str(handle.value).lower()
    value = int("".join("1" if ch == "1" else "0" for ch in text), 2)
    known = int("".join("1" if ch in "01" else "0" for ch in text), 2)
    return value, known


def describe_beat(beat):
    if beat is None:
        return "none"
    is_end, payload = beat
    if is_end:
        return f"END {packing.END_PAYLOAD.unpack(payload)}"
    return f"JET {packing.JET_PAYLOAD.unpack(payload, signed=('eta',))}"


def compare(index, expected, observed):
    beat, pulses, run_beat, event_open, run_event_open = expected
    (beat_value, beat_known), (event_value, event_known), singles = observed
    errors = []
    fields = packing.BEAT.unpack(beat_value)
    known = packing.BEAT.unpack(beat_known)
    full = {name: (1 << width) - 1 for name, width, _ in packing.BEAT.fields}

    if known["valid"] != 1:
        errors.append("beat valid unknown")
    elif beat is None and fields["valid"]:
        errors.append("unexpected beat "
                      + describe_beat((fields["is_end"], fields["payload"])))
    elif beat is not None:
        if not fields["valid"]:
            errors.append(f"missing beat {describe_beat(beat)}")
        elif known["is_end"] != 1 or known["payload"] != full["payload"]:
            errors.append("beat fields unknown")
        elif (fields["is_end"], fields["payload"]) != beat:
            errors.append(f"beat {describe_beat((fields['is_end'], fields['payload']))}, "
                          f"expected {describe_beat(beat)}")
    for name in BEAT_SIDE_FIELDS:
        if known[name] != full[name] or fields[name] != 0:
            errors.append(f"beat field {name} not zero")

    if event_known != (1 << packing.FRAMER_EVENTS.width) - 1:
        errors.append("events unknown")
    elif event_value != pulses:
        errors.append(f"events {packing.FRAMER_EVENTS.unpack(event_value)}, "
                      f"expected {packing.FRAMER_EVENTS.unpack(pulses)}")

    for name, want in (("run_beat_o", run_beat), ("event_open_o", event_open),
                       ("run_event_open_o", run_event_open)):
        value, known_bit = singles[name]
        if not known_bit:
            errors.append(f"{name} unknown")
        elif value != want:
            errors.append(f"{name} {value}, expected {want}")
    return [f"cycle ending at edge {index}: {e}" for e in errors]


async def watchdog(dut, limit):
    for _ in range(limit):
        await RisingEdge(dut.clk_i)
    raise AssertionError(f"watchdog: stream not finished after {limit} cycles")


def drive(dut, cycle, spare):
    dut.rst_ni.value = cycle.rst
    dut.valid_i.value = cycle.valid
    dut.data_i.value = cycle.data
    dut.last_i.value = cycle.last
    dut.cfg_i.value = packing.CONFIG.pack(
        run=cycle.run, event_timeout=cycle.timeout, rho_limit=cycle.rho_limit, **spare)
    dut.edge_low_i.value = cycle.edge_low & 0xFFF
    dut.edge_high_i.value = cycle.edge_high & 0xFFF


async def run_stream(dut, stream, tally=None):
    """Drives the stream and checks every output in every cycle against the model."""
    stream.idle(LATENCY + 2)
    cycles = stream.cycles
    trace = expected_trace(cycles)
    rng = random.Random(len(cycles))
    spare = {"ht_pt_min": rng.getrandbits(16), "ht_eta_max": rng.getrandbits(11),
             "mht_pt_min": rng.getrandbits(16), "mht_eta_max": rng.getrandbits(11)}

    # Reset and clock are written at once rather than in the next write phase,
    # because the simulator can take a first edge from its random start values
    # before that phase and the assertions would then see random state.
    dut.rst_ni.value = Immediate(0)
    dut.clk_i.value = Immediate(0)
    drive(dut, cycles[0], spare)
    await Timer(1, unit="ns")
    clock = Clock(dut.clk_i, CLOCK_NS, unit="ns")
    clock.start()
    guard = cocotb.start_soon(watchdog(dut, len(cycles) + 16))

    # Inputs are changed and outputs read at the falling edge, so the value read
    # there is the one sampled at the next rising edge.
    errors = []
    for index, cycle in enumerate(cycles):
        await FallingEdge(dut.clk_i)
        if trace[index] is not None:
            observed = (read_bits(dut.beat_o), read_bits(dut.events_o),
                        {name: read_bits(getattr(dut, name))
                         for name in ("run_beat_o", "event_open_o", "run_event_open_o")})
            errors += compare(index, trace[index], observed)
            if tally is not None:
                tally_pulses(tally, trace[index])
        drive(dut, cycle, spare)
    guard.cancel()
    clock.stop()

    for line in errors[:20]:
        dut._log.error(line)
    assert not errors, f"{len(errors)} mismatches in {len(cycles)} cycles"


def tally_pulses(tally, expected):
    beat, pulses, _, _, _ = expected
    fields = packing.FRAMER_EVENTS.unpack(pulses)
    for name, value in fields.items():
        tally[name] = tally.get(name, 0) + value
    if beat is not None:
        key = "end_beats" if beat[0] else "jet_beats"
        tally[key] = tally.get(key, 0) + 1


# DIRECTED CASES

@cocotb.test()
async def test_clean_events(dut):
    s = Stream(seed=11)
    for jets in (0, 1, 5, 64, 12):
        s.event(jets)
        s.idle(2)
    s.event(3)
    s.event(4)
    s.run = 0
    s.idle(1)
    s.event(6)
    s.run = 1
    s.event(2)
    await run_stream(dut, s)


@cocotb.test()
async def test_fault_classes(dut):
    s = Stream(seed=12, edge_low=-600, edge_high=600, rho_limit=300)

    # stray words outside an event
    s.jet()
    s.trailer(jet_count=0, crc=0)
    s.word(0x0123_4567_89AB_CDEF & ((1 << 62) - 1))
    s.word(header_word(reserved=1))
    s.word(header_word(), last=1)
    s.idle(3)

    # malformed words inside an event, kept in the CRC
    s.header(rho=100)
    s.jets(2)
    s.word(0)
    s.word(jet_word(reserved=0x100))
    s.word(header_word(reserved=0x20))
    s.word(trailer_word(jet_count=2), last=0)
    s.jet(last=1)
    s.jets(1)
    s.trailer()
    s.idle(2)

    # length, CRC and both
    s.header()
    s.jets(3)
    s.trailer(jet_count=4)
    s.header()
    s.jets(3)
    s.trailer(crc=0xDEADBEEF)
    s.header()
    s.jets(3)
    s.trailer(jet_count=1, crc=1)

    # bad rho, also on a header that closes an event
    s.header(rho=301)
    s.jets(2)
    s.header(rho=4095)
    s.jets(2)
    s.trailer()
    s.header(rho=300)
    s.trailer()

    # eta range faults and a saturated pt
    s.header()
    s.jet(eta=-601)
    s.jet(eta=600, pt=0xFFFF)
    s.jet(eta=0)
    s.trailer()

    # missing trailer by timeout
    s.timeout = 10
    s.header()
    s.jets(4)
    s.idle(12)
    s.timeout = 80
    s.event(1)
    await run_stream(dut, s)


@cocotb.test()
async def test_full_slot(dut):
    s = Stream(seed=13)
    for _ in range(3):
        s.header()
        s.jets(64)
        s.idle(6)
        s.trailer()
    s.header()
    s.jets(63)
    s.idle(7)
    s.trailer()
    s.event(0)
    await run_stream(dut, s)


@cocotb.test()
async def test_timeout_edges(dut):
    s = Stream(seed=14)
    for timeout in (80, 5, 1, 255):
        s.timeout = timeout
        for offset in (-1, 0, 1):
            distance = timeout + offset
            for closer in ("trailer", "header"):
                if distance < 1:
                    continue
                s.header()
                if distance >= 2:
                    s.jets(1)
                    s.idle(distance - 2)
                if closer == "trailer":
                    s.trailer()
                else:
                    s.header()
                    s.trailer()
                s.idle(3)

        # a jet, a malformed word and a bubble at the timeout edge
        if timeout >= 2:
            s.header()
            s.idle(timeout - 1)
            s.jet()
            s.header()
            s.idle(timeout - 1)
            s.word(0)
            s.header()
            s.jet()
            s.idle(timeout)
            s.trailer()
            s.idle(2)

    # disabled, then enabled mid-event with the age already past it
    s.timeout = 0
    s.header()
    s.idle(300)
    s.trailer()
    s.header()
    s.idle(20)
    s.timeout = 10
    s.idle(5)
    s.trailer()

    # the age stops at 255, and a timeout set below it closes the event at once
    s.timeout = 0
    s.header()
    s.idle(270)
    s.timeout = 20
    s.idle(30)
    s.timeout = 255
    s.idle(2)
    s.timeout = 80

    # a timeout that is lowered while the event is open
    s.timeout = 200
    s.header()
    s.idle(10)
    s.timeout = 15
    s.idle(10)
    s.timeout = 80
    await run_stream(dut, s)


@cocotb.test()
async def test_consecutive_headers(dut):
    s = Stream(seed=15, rho_limit=500)
    s.header()
    s.header()
    s.header(rho=900)
    s.header()
    s.jets(2)
    s.header()
    s.run = 0
    s.header()
    s.header(rho=501)
    s.run = 1
    s.header()
    s.trailer()
    await run_stream(dut, s)


@cocotb.test()
async def test_missing_trailer_then_header(dut):
    s = Stream(seed=16)
    s.header()
    s.jets(5)
    s.header()
    s.jets(3)
    s.trailer()
    s.header()
    s.jets(64)
    s.jets(2)
    s.header()
    s.trailer()
    await run_stream(dut, s)


@cocotb.test()
async def test_eta_edges(dut):
    s = Stream(seed=17, edge_low=-800, edge_high=800)
    etas = (-1024, -801, -800, -799, 0, 798, 799, 800, 801, 1023)

    def eta_event():
        s.header()
        for eta in etas:
            s.jet(eta=eta)
        s.trailer()
        s.idle(2)

    eta_event()
    for low, high in ((-1024, 1024), (-2048, 2047), (500, -500), (1500, 1600),
                      (-1500, -1200), (0, 0), (-1024, -1024), (1023, 1024)):
        s.edge_low = low
        s.edge_high = high
        eta_event()
    s.run = 0
    s.edge_low = 0
    s.edge_high = 1
    s.idle(1)
    eta_event()
    await run_stream(dut, s)


@cocotb.test()
async def test_over_length(dut):
    s = Stream(seed=18, timeout=0)
    for jets, count in ((64, None), (65, None), (70, None), (70, 64), (140, None), (140, 12)):
        s.header()
        s.jets(jets)
        s.trailer(jet_count=count)
    s.run = 0
    s.idle(1)
    s.header()
    s.jets(66)
    s.trailer()
    s.run = 1
    s.header()
    s.jets(65)
    s.idle(1)
    s.header()
    s.trailer()
    await run_stream(dut, s)


@cocotb.test()
async def test_tlast_on_jet(dut):
    s = Stream(seed=19)
    s.header()
    s.jets(2)
    s.jet(last=1)
    s.jets(1)
    s.trailer()
    s.jet(last=1)
    s.header()
    s.jet(last=1)
    s.trailer(jet_count=1)
    await run_stream(dut, s)


@cocotb.test()
async def test_mode_change_at_header(dut):
    s = Stream(seed=20, run=0)
    s.idle(2)
    s.header()
    s.run = 1  # the write lands at the header's own edge, so this header stays in configuration
    s.jets(2)
    s.trailer()
    s.header()
    s.jets(2)
    s.trailer()

    s.header()
    s.run = 0
    s.jets(2)
    s.trailer()
    s.run = 1
    s.idle(1)
    s.run = 0
    s.header()
    s.jets(1)
    s.trailer()

    # a run write just before the header is already in force for it
    s.run = 1
    s.header()
    s.jets(1)
    s.run = 0
    s.header()
    s.run = 1
    s.header()
    s.jets(2)
    s.trailer()
    await run_stream(dut, s)


@cocotb.test()
async def test_reset_mid_event(dut):
    s = Stream(seed=21)
    s.header()
    s.jets(3)
    s.reset(1)
    s.jets(2)
    s.trailer()
    s.event(2)

    s.header()
    s.jets(2)
    s.reset(3)
    s.header()
    s.jets(1)
    s.trailer()

    s.header()
    s.jet()
    s.reset(1)
    s.header()
    s.jets(1)
    s.trailer()

    # reset with the closing word in flight
    s.header()
    s.jets(1)
    s.trailer()
    s.reset(1)
    s.idle(2)
    s.header()
    s.trailer()
    s.jet()
    s.jet()
    s.reset(2)
    s.event(1)
    await run_stream(dut, s)


# RANDOM STREAMS

def random_word(rng):
    choice = rng.random()
    if choice < 0.25:
        return rng.getrandbits(64), rng.getrandbits(1)
    if choice < 0.5:
        return jet_word(pt=rng.getrandbits(16)), 0
    if choice < 0.75:
        return trailer_word(jet_count=rng.getrandbits(7), crc=rng.getrandbits(32)), 1
    kind = rng.choice((KIND_HEADER, KIND_JET, KIND_TRAILER, 0))
    return (kind << 62) | (1 << rng.randrange(56, 62)), int(kind == KIND_TRAILER)


def random_stream(seed, length, bubble, fault, timeouts):
    s = Stream(seed=seed)
    rng = s.rng
    while len(s) < length:
        if rng.random() < 0.15:
            s.run = int(rng.random() < 0.75)
            s.timeout = rng.choice(timeouts)
            s.rho_limit = rng.choice((1024, rng.getrandbits(12)))
            low = rng.randrange(-1100, 200)
            s.edge_low = low
            s.edge_high = rng.randrange(low, 1100)
        if rng.random() < 0.01:
            s.reset(rng.randrange(1, 4))
        for _ in range(rng.choice((0, 0, 0, 1, 3))):
            s.word(*random_word(rng))
            s.idle(rng.random() < bubble)

        header = {}
        if rng.random() < fault:
            header["rho"] = rng.getrandbits(12)
        s.header(**header)
        jets = rng.choice((0, rng.randrange(0, 12), rng.randrange(0, 40), rng.randrange(60, 72)))
        for _ in range(jets):
            while rng.random() < bubble:
                s.idle()
            if rng.random() < fault / 4:
                s.word(*random_word(rng))
            pt = 0xFFFF if rng.random() < 0.05 else rng.getrandbits(16)
            s.jet(pt=pt, last=int(rng.random() < fault / 8))

        ending = rng.random()
        if ending < 0.1:
            s.idle(rng.randrange(0, 100))
        elif ending < 0.2:
            pass
        else:
            s.idle(rng.randrange(0, 4) if rng.random() < 0.8 else rng.randrange(0, 90))
            count = None
            crc = None
            if rng.random() < fault:
                count = rng.getrandbits(7)
            if rng.random() < fault:
                crc = rng.getrandbits(32)
            s.trailer(jet_count=count, crc=crc, last=int(rng.random() > fault / 8))
        s.idle(rng.choice((0, 0, 1, 2, rng.randrange(0, 8))))
    return s


@cocotb.test()
async def test_random_streams(dut):
    tally = {}
    plans = ((101, 5000, 0.05, 0.2, (80,)),
             (102, 5000, 0.3, 0.3, (0, 20, 40, 80)),
             (103, 5000, 0.1, 0.5, (1, 3, 8, 30)),
             (104, 5000, 0.0, 0.05, (80, 255)),
             (105, 5000, 0.02, 0.1, (0, 72, 73)),
             (106, 5000, 0.5, 0.8, (2, 5, 80)))
    for seed, length, bubble, fault, timeouts in plans:
        await run_stream(dut, random_stream(seed, length, bubble, fault, timeouts), tally)
    dut._log.info(f"random streams: {tally}")
    missing = [name for name in EVENT_NAMES + ["jet_beats", "end_beats"] if not tally.get(name)]
    assert not missing, f"random streams never raised {missing}"
