import random

import cocotb
from cocotb.clock import Clock
from cocotb.handle import Immediate
from cocotb.triggers import FallingEdge, Timer

import packing

LATENCY = 1
TOP_JETS = 12
ENTRY_BITS = 44
TIMEOUT_US = 400


def jet(rng, pt, **fields):
    values = {"pt": pt, "eta": rng.randrange(-1024, 1024), "phi": rng.randrange(1024),
              "index": rng.randrange(64)}
    values.update(fields)
    values["kind"] = "jet"
    return values


def end():
    return {"kind": "end"}


def bubble():
    return {"kind": "bubble"}


def encode(beat, rng):
    """Packs a result beat. Fields that the sorter must ignore get random values."""
    junk_payload = rng.getrandbits(packing.PAYLOAD_WIDTH)
    junk = {"flags": rng.getrandbits(5), "bin": rng.getrandbits(6)}
    if beat["kind"] == "bubble":
        return packing.RESULT.pack(valid=0, is_end=rng.randrange(2), payload=junk_payload, **junk)
    if beat["kind"] == "end":
        return packing.RESULT.pack(valid=1, is_end=1, payload=junk_payload, **junk)
    fields = packing.JET_PAYLOAD.unpack(junk_payload)
    fields.update({k: beat[k] for k in ("pt", "eta", "phi", "index")})
    return packing.RESULT.pack(valid=1, is_end=0, payload=packing.JET_PAYLOAD.pack(**fields),
                               **junk)


def expected_lists(schedule):
    """Maps the slot of each END to its (list bits, count), from a stable sort by falling pt."""
    lists = {}
    event = []
    for slot, beat in enumerate(schedule):
        if beat["kind"] == "jet":
            event.append((len(event), beat))
        elif beat["kind"] == "end":
            ranked = sorted(event, key=lambda item: (-item[1]["pt"], item[0]))[:TOP_JETS]
            bits = 0
            for k, (_, entry) in enumerate(ranked):
                word = packing.TOP_ENTRY.pack(valid=1, index=entry["index"], phi=entry["phi"],
                                              eta=entry["eta"], pt=entry["pt"])
                bits |= word << (ENTRY_BITS * k)
            lists[slot] = (bits, len(ranked))
            event = []
    return lists


async def start(dut):
    # Reset and clock are set before the first evaluation. A random start can otherwise show the
    # design a clock edge at time 0 with reset high and unreset flops.
    dut.rst_ni.value = Immediate(0)
    dut.clk_i.value = Immediate(0)
    dut.result_i.value = 0
    await Timer(1, unit="ns")
    cocotb.start_soon(Clock(dut.clk_i, 2, unit="ns").start())
    for _ in range(4):
        await FallingEdge(dut.clk_i)
        assert int(dut.list_valid_o.value) == 0, "list valid in reset"
    dut.rst_ni.value = 1


def show(bits, count):
    entries = [(e["valid"], e["pt"], e["index"]) for e in packing.top_entries(bits)]
    return f"count={count} entries={entries}"


async def run_stream(dut, beats, rng, max_cycles, release=False):
    """Drives one beat per cycle and checks every list against the model at its exact cycle."""
    schedule = list(beats) + [bubble()] * (LATENCY + 2)
    assert len(schedule) <= max_cycles, "stream longer than the cycle watchdog"
    lists = expected_lists(schedule)
    errors = 0
    for slot, beat in enumerate(schedule):
        await FallingEdge(dut.clk_i)
        valid = int(dut.list_valid_o.value)
        want = lists.get(slot - LATENCY)
        if want is None:
            if valid:
                errors += 1
                dut._log.error(f"slot {slot}: list valid without an END")
        elif not valid:
            errors += 1
            dut._log.error(f"slot {slot}: list missing for the END at slot {slot - LATENCY}")
        else:
            got = (int(dut.list_o.value), int(dut.list_count_o.value))
            if got != want:
                errors += 1
                if errors <= 10:
                    dut._log.error(f"slot {slot}: got  {show(*got)}")
                    dut._log.error(f"slot {slot}: want {show(*want)}")
        if release and slot == 0:
            dut.rst_ni.value = 1
        dut.result_i.value = encode(beat, rng)
    assert errors == 0, f"{errors} cycles mismatched"
    return len(lists)


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def directed_events(dut):
    """Empty events, ties, zero pt, 12 and 13 equal jets, and END beats one cycle apart."""
    rng = random.Random(21)
    beats = [end()]
    beats += [end(), end(), end()]
    beats += [jet(rng, 0), end()]
    beats += [jet(rng, 0), jet(rng, 0), jet(rng, 5), jet(rng, 0), end()]
    beats += [jet(rng, 700, index=i) for i in range(12)] + [end()]
    beats += [jet(rng, 700, index=i) for i in range(13)] + [end()]
    beats += [jet(rng, 700, index=i) for i in range(12)] + [jet(rng, 701, index=12), end()]
    beats += [jet(rng, 0, index=i) for i in range(13)] + [end()]
    beats += [jet(rng, 0xFFFF), jet(rng, 0xFFFE), jet(rng, 0xFFFF), jet(rng, 1), end()]
    beats += [jet(rng, 10 * i) for i in range(20)] + [end()]
    beats += [jet(rng, 1000 - 10 * i) for i in range(20)] + [end()]
    beats += [jet(rng, 50), end(), jet(rng, 60), end(), jet(rng, 70), bubble(), end()]
    beats += [jet(rng, rng.randrange(0x10000), index=i) for i in range(64)] + [end(), end()]
    await start(dut)
    events = await run_stream(dut, beats, rng, max_cycles=400)
    assert events == beats.count(end())


def random_event(rng, jets, pts, gap):
    beats = []
    for index in range(jets):
        beats.append(jet(rng, rng.choice(pts), index=index))
        while rng.random() < gap:
            beats.append(bubble())
    return beats


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def random_events(dut):
    """Random events with heavy ties, bubbles inside and between events, and short gaps."""
    rng = random.Random(22)
    beats = []
    for _ in range(300):
        jets = rng.choice([0, 1, 2, 11, 12, 13, 14, 30, 64, rng.randrange(65)])
        style = rng.random()
        if style < 0.3:
            pts = [0, 1, 2, 3]
        elif style < 0.6:
            pts = [0, 0xFFFF, 0xFFFE, 400, 400, 401]
        else:
            pts = list(range(0x10000))
        beats += random_event(rng, jets, pts, gap=rng.choice([0.0, 0.1, 0.5]))
        beats.append(end())
        while rng.random() < 0.3:
            beats.append(bubble())
    await start(dut)
    await run_stream(dut, beats, rng, max_cycles=20000)


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def reset_in_event(dut):
    """A reset in mid-event clears the cells, and an END right after release finds them empty."""
    rng = random.Random(23)
    await start(dut)
    await run_stream(dut, [jet(rng, 300 + i) for i in range(8)], rng, max_cycles=20)
    await FallingEdge(dut.clk_i)
    dut.rst_ni.value = 0
    dut.result_i.value = encode(end(), rng)
    for _ in range(3):
        await FallingEdge(dut.clk_i)
        assert int(dut.list_valid_o.value) == 0, "list valid in reset"
    beats = [end(), jet(rng, 9), jet(rng, 9), end()]
    await run_stream(dut, beats, rng, max_cycles=20, release=True)
