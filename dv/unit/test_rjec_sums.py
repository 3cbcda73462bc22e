import math
import random

import cocotb
from cocotb.clock import Clock
from cocotb.handle import Immediate
from cocotb.triggers import FallingEdge, Timer

import packing

LATENCY = 6
LIST_DELAY = 1
TOP_JETS = 12
ENTRY_BITS = 44
PT_SATURATED = 0xFFFF
HT_MAX = (1 << 20) - 1
MHT_MIN = -(1 << 19)
MHT_MAX = (1 << 19) - 1
CONFIG_EVENT_FLAG = 1 << 6
TIMEOUT_US = 400
DRAIN = LATENCY + 2

SINE = [math.floor(16384 * math.sin(2 * math.pi * i / 1024) + 0.5) for i in range(257)]
SUM_FLAGS = packing.Layout(("mhty", 1), ("mhtx", 1), ("ht", 1))


def trig(phi):
    """Returns (sin, cos) of phi from the quarter-wave table."""
    quadrant, phase = phi >> 8, phi & 255
    if quadrant == 0:
        return SINE[phase], SINE[256 - phase]
    if quadrant == 1:
        return SINE[256 - phase], -SINE[phase]
    if quadrant == 2:
        return -SINE[phase], -SINE[256 - phase]
    return -SINE[256 - phase], SINE[phase]


def sign(value):
    return (value > 0) - (value < 0)


def clamp_mht(value):
    clamped = min(max(value, MHT_MIN), MHT_MAX)
    return clamped, int(clamped != value)


def event_sums(jets, cfg):
    """HT, MHTx and MHTy of one event, as (ht, mhtx, mhty, sum flag bits)."""
    ht = mhtx = mhty = 0
    ht_sat = mhtx_sat = mhty_sat = 0
    for beat in jets:
        pt, eta, phi = beat["pt"], beat["eta"], beat["phi"]
        if pt >= cfg["ht_pt_min"] and abs(eta) <= cfg["ht_eta_max"]:
            if pt == PT_SATURATED:
                ht, ht_sat = HT_MAX, 1
            else:
                ht_sat |= int(ht + pt > HT_MAX)
                ht = min(ht + pt, HT_MAX)
        if pt >= cfg["mht_pt_min"] and abs(eta) <= cfg["mht_eta_max"]:
            sin, cos = trig(phi)
            x_term = sign(cos) * ((pt * abs(cos) + 8192) >> 14)
            y_term = sign(sin) * ((pt * abs(sin) + 8192) >> 14)
            mhtx, clamped_x = clamp_mht(mhtx - x_term)
            mhty, clamped_y = clamp_mht(mhty - y_term)
            mhtx_sat |= clamped_x
            mhty_sat |= clamped_y
            if pt == PT_SATURATED:
                mhtx_sat = mhty_sat = 1
    return ht, mhtx, mhty, SUM_FLAGS.pack(mhty=mhty_sat, mhtx=mhtx_sat, ht=ht_sat)


def config(rng, ht_pt_min=0, ht_eta_max=1024, mht_pt_min=0, mht_eta_max=1024):
    return {"run": rng.randrange(2), "event_timeout": rng.randrange(256),
            "rho_limit": rng.randrange(4096), "ht_pt_min": ht_pt_min, "ht_eta_max": ht_eta_max,
            "mht_pt_min": mht_pt_min, "mht_eta_max": mht_eta_max}


def random_config(rng):
    return config(rng, ht_pt_min=rng.choice([0, 0, 100, 5000, rng.randrange(0x10000)]),
                  ht_eta_max=rng.choice([1024, 2047, 0, 500, rng.randrange(2048)]),
                  mht_pt_min=rng.choice([0, 0, 100, 5000, rng.randrange(0x10000)]),
                  mht_eta_max=rng.choice([1024, 2047, 0, 500, rng.randrange(2048)]))


def jet(pt, eta=0, phi=0):
    return {"kind": "jet", "pt": pt, "eta": eta, "phi": phi}


def end(rng, flags=None, top=None):
    if top is None:
        count = rng.randrange(TOP_JETS + 1)
        top = [packing.TOP_ENTRY.pack(valid=1, index=rng.randrange(64), phi=rng.randrange(1024),
                                      eta=rng.randrange(-1024, 1024), pt=rng.randrange(0x10000))
               for _ in range(count)]
    return {"kind": "end", "pad": rng.randrange(256), "bx": rng.randrange(4096),
            "event_number": rng.randrange(1 << 24), "rho": rng.randrange(4096),
            "vertices": rng.randrange(256), "jets_received": rng.randrange(128),
            "jets_forwarded": rng.randrange(65),
            "flags": rng.randrange(128) if flags is None else flags, "top": top}


def bubble():
    return {"kind": "bubble"}


def encode(beat, rng):
    """Packs a result beat. Fields that the sums must ignore get random values."""
    junk_payload = rng.getrandbits(packing.PAYLOAD_WIDTH)
    junk = {"flags": rng.getrandbits(5), "bin": rng.getrandbits(6)}
    if beat["kind"] == "bubble":
        return packing.RESULT.pack(valid=0, is_end=rng.randrange(2), payload=junk_payload, **junk)
    if beat["kind"] == "end":
        payload = packing.END_PAYLOAD.pack(**{k: beat[k] for k in (
            "pad", "bx", "event_number", "rho", "vertices", "jets_received", "jets_forwarded",
            "flags")})
        return packing.RESULT.pack(valid=1, is_end=1, payload=payload, **junk)
    fields = packing.JET_PAYLOAD.unpack(junk_payload)
    fields.update({k: beat[k] for k in ("pt", "eta", "phi")})
    return packing.RESULT.pack(valid=1, is_end=0, payload=packing.JET_PAYLOAD.pack(**fields),
                               **junk)


def list_bits(top):
    bits = 0
    for k, word in enumerate(top):
        bits |= word << (ENTRY_BITS * k)
    return bits


def expected_summaries(schedule):
    """Maps the slot of each END to its summary record."""
    summaries = {}
    event = []
    for slot, (beat, cfg) in enumerate(schedule):
        if beat["kind"] == "jet":
            event.append((beat, cfg))
        elif beat["kind"] == "end":
            # the configuration is constant over an event, so any of its jets gives it
            ht, mhtx, mhty, sum_flags = event_sums([b for b, _ in event],
                                                   event[0][1] if event else cfg)
            summaries[slot] = packing.SUMMARY.pack(
                reserved=0, top=list_bits(beat["top"]), top_count=len(beat["top"]), mhty=mhty,
                mhtx=mhtx, ht=ht, sum_flags=sum_flags, flags=beat["flags"],
                jets_forwarded=beat["jets_forwarded"], jets_received=beat["jets_received"],
                vertices=beat["vertices"], rho=beat["rho"], event_number=beat["event_number"],
                bx=beat["bx"])
            event = []
    return summaries


def show(bits):
    fields = packing.SUMMARY.unpack(bits, signed=("mhtx", "mhty"))
    fields["top"] = [(e["valid"], e["pt"]) for e in packing.top_entries(fields["top"])]
    return str(fields)


async def start(dut, rng):
    # Reset and clock are set before the first evaluation. A random start can otherwise show the
    # design a clock edge at time 0 with reset high and unreset flops.
    dut.rst_ni.value = Immediate(0)
    dut.clk_i.value = Immediate(0)
    dut.result_i.value = 0
    dut.cfg_i.value = packing.CONFIG.pack(**config(rng))
    dut.list_valid_i.value = 0
    dut.list_i.value = 0
    dut.list_count_i.value = 0
    await Timer(1, unit="ns")
    cocotb.start_soon(Clock(dut.clk_i, 2, unit="ns").start())
    for _ in range(4):
        await FallingEdge(dut.clk_i)
        assert int(dut.sum_valid_o.value) == 0, "summary valid in reset"
        assert int(dut.sum_data_o.value) == 0, "summary data in reset"
    dut.rst_ni.value = 1


async def run_stream(dut, segments, rng, max_cycles, release=False):
    """Drives (config, beats) segments one beat per cycle and checks every summary bit and cycle.

    The configuration changes only between segments, after the pipeline has drained, and the
    sorter's list is played one cycle after each END with random values in between.
    """
    schedule = []
    for number, (cfg, beats) in enumerate(segments):
        if number > 0:
            schedule += [(bubble(), cfg)] * DRAIN
        schedule += [(beat, cfg) for beat in beats]
    schedule += [(bubble(), schedule[-1][1])] * DRAIN
    assert len(schedule) <= max_cycles, "stream longer than the cycle watchdog"
    summaries = expected_summaries(schedule)
    errors = 0
    for slot, (beat, cfg) in enumerate(schedule):
        await FallingEdge(dut.clk_i)
        got = (int(dut.sum_valid_o.value), int(dut.sum_last_o.value), int(dut.sum_data_o.value))
        want_bits = summaries.get(slot - LATENCY)
        want = (0, 0, 0) if want_bits is None else (1, 1, want_bits)
        if got != want:
            errors += 1
            if errors <= 6:
                dut._log.error(f"slot {slot}: got  valid={got[0]} last={got[1]} {show(got[2])}")
                dut._log.error(f"slot {slot}: want valid={want[0]} last={want[1]} {show(want[2])}")
        if release and slot == 0:
            dut.rst_ni.value = 1
        previous = schedule[slot - LIST_DELAY][0] if slot >= LIST_DELAY else bubble()
        if previous["kind"] == "end":
            dut.list_valid_i.value = 1
            dut.list_i.value = list_bits(previous["top"])
            dut.list_count_i.value = len(previous["top"])
        else:
            dut.list_valid_i.value = 0
            dut.list_i.value = rng.getrandbits(TOP_JETS * ENTRY_BITS)
            dut.list_count_i.value = rng.randrange(16)
        dut.cfg_i.value = packing.CONFIG.pack(**cfg)
        dut.result_i.value = encode(beat, rng)
    assert errors == 0, f"{errors} cycles mismatched"
    return len(summaries)


def single_jet_events(rng, jets):
    beats = []
    for beat in jets:
        beats += [beat, end(rng)]
    return beats


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def cut_boundaries(dut):
    """Thresholds and eta cuts exactly at their boundaries, |eta| = 1024 and the widest cuts."""
    rng = random.Random(31)
    segments = []
    cfg = config(rng, ht_pt_min=1000, ht_eta_max=500, mht_pt_min=2000, mht_eta_max=300)
    jets = [jet(pt, eta, rng.randrange(1024))
            for pt in (999, 1000, 1001, 1999, 2000, 2001)
            for eta in (0, 299, 300, 301, -300, -301, 499, 500, 501, -500, -501)]
    segments.append((cfg, single_jet_events(rng, jets)))
    segments.append((cfg, jets + [end(rng)]))

    for eta_max in (1024, 1023, 2047, 0, 1):
        cfg = config(rng, ht_eta_max=eta_max, mht_eta_max=eta_max)
        jets = [jet(4000, eta, 100) for eta in (-1024, 1023, -1023, 0, 1, -1)]
        segments.append((cfg, single_jet_events(rng, jets)))

    cfg = config(rng, ht_pt_min=0xFFFF, mht_pt_min=0xFFFF)
    jets = [jet(0xFFFE, 0, 0), jet(0xFFFF, 0, 0), jet(0xFFFF, -1024, 700)]
    segments.append((cfg, single_jet_events(rng, jets)))

    cfg = config(rng, ht_pt_min=0, mht_pt_min=0, ht_eta_max=0, mht_eta_max=0)
    jets = [jet(0, 0, 0), jet(0, 1, 0), jet(1, 0, 300)]
    segments.append((cfg, single_jet_events(rng, jets)))
    await start(dut, rng)
    await run_stream(dut, segments, rng, max_cycles=1000)


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def phi_quadrants(dut):
    """Every quadrant boundary, and a full turn of phi at several pt."""
    rng = random.Random(32)
    cfg = config(rng)
    boundaries = [0, 1, 127, 128, 254, 255, 256, 257, 383, 384, 510, 511, 512, 513, 639, 640,
                  766, 767, 768, 769, 895, 896, 1022, 1023]
    jets = [jet(pt, rng.randrange(-1024, 1024), phi)
            for pt in (1, 1000, 65534, 0xFFFF) for phi in boundaries]
    segments = [(cfg, single_jet_events(rng, jets))]
    turn = [jet(rng.randrange(0x10000), 0, phi) for phi in range(1024)]
    segments.append((cfg, single_jet_events(rng, turn)))
    await start(dut, rng)
    await run_stream(dut, segments, rng, max_cycles=3000)


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def saturation(dut):
    """HT overflow by saturated and by unsaturated jets, and MHT saturation in both signs."""
    rng = random.Random(33)
    cfg = config(rng)
    # only saturated jets pass the MHT cut here, so HT saturates alone
    ht_cfg = config(rng, mht_pt_min=0xFFFF)
    full = [jet(65534, 0, 100) for _ in range(16)]  # 1,048,544
    ht_events = [
        ([jet(0xFFFF, 0, rng.randrange(1024)) for _ in range(64)], (HT_MAX, None, None, 0b111)),
        ([jet(65534, 0, 100) for _ in range(17)], (HT_MAX, 0, 0, 0b001)),
        (full + [jet(31, 0, 0)], (HT_MAX, 0, 0, 0b000)),
        (full + [jet(31, 0, 0), jet(0, 0, 0)], (HT_MAX, 0, 0, 0b000)),
        (full + [jet(31, 0, 0), jet(1, 0, 0)], (HT_MAX, 0, 0, 0b001)),
        ([jet(0xFFFF, 0, 0), jet(5, 0, 0)], (HT_MAX, -65535, 0, 0b111)),
    ]
    events = [
        ([jet(65534, 5, 0) for _ in range(8)] + [jet(16, 5, 0)], (None, MHT_MIN, 0, 0b000)),
        ([jet(65534, 0, 0) for _ in range(9)], (None, MHT_MIN, 0, 0b010)),
        ([jet(65534, 0, 0) for _ in range(9)] + [jet(65534, 0, 512)],
         (None, MHT_MIN + 65534, 0, 0b010)),
        ([jet(65534, 0, 512) for _ in range(9)], (None, MHT_MAX, 0, 0b010)),
        ([jet(65534, 0, 512) for _ in range(8)] + [jet(15, 0, 512)], (None, MHT_MAX, 0, 0b000)),
        ([jet(65534, 0, 512) for _ in range(8)] + [jet(16, 0, 512)], (None, MHT_MAX, 0, 0b010)),
        ([jet(65534, 0, 256) for _ in range(9)], (None, 0, MHT_MIN, 0b100)),
        ([jet(65534, 0, 768) for _ in range(9)], (None, 0, MHT_MAX, 0b100)),
        ([jet(65534, 0, 768) for _ in range(9)] + [jet(65534, 0, 256) for _ in range(3)],
         (None, 0, MHT_MAX - 3 * 65534, 0b100)),
        ([jet(65534, 0, 128) for _ in range(12)], (None, MHT_MIN, MHT_MIN, 0b110)),
        ([jet(65534, 0, 640) for _ in range(12)], (None, MHT_MAX, MHT_MAX, 0b110)),
        ([jet(0xFFFF, -48, 128)], (HT_MAX, None, None, 0b111)),
    ]

    # the stimulus is checked against the intended corner before it is used
    segments = []
    for segment_cfg, segment_events in ((ht_cfg, ht_events), (cfg, events)):
        beats = []
        for jets, intended in segment_events:
            for got, want in zip(event_sums(jets, segment_cfg), intended):
                assert want is None or got == want, f"stimulus misses its corner: {got} != {want}"
            beats += jets + [end(rng)]
        segments.append((segment_cfg, beats))
    await start(dut, rng)
    await run_stream(dut, segments, rng, max_cycles=1000)


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def back_to_back(dut):
    """END beats one cycle apart, a jet right after an END, and configuration-mode events."""
    rng = random.Random(34)
    cfg = config(rng)
    beats = [end(rng, flags=CONFIG_EVENT_FLAG, top=[]) for _ in range(5)]
    beats += [jet(100, 0, 0), end(rng), jet(200, 0, 256), end(rng), end(rng), jet(300, 0, 512)]
    beats += [end(rng), jet(400, 0, 768), jet(500, 10, 50), end(rng)]
    beats += [end(rng, flags=CONFIG_EVENT_FLAG, top=[]), jet(0xFFFF, 0, 0), end(rng)]
    beats += [end(rng, flags=CONFIG_EVENT_FLAG | 1, top=[])] * 3
    await start(dut, rng)
    await run_stream(dut, [(cfg, beats)], rng, max_cycles=200)


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def random_events(dut):
    """Random events under random cuts, with bubbles inside and between events."""
    rng = random.Random(35)
    segments = []
    for _ in range(12):
        cfg = random_config(rng)
        beats = []
        for _ in range(25):
            jets = rng.choice([0, 1, 5, 12, 40, 64, rng.randrange(65)])
            high = rng.random() < 0.3
            for _ in range(jets):
                pt = rng.choice([0xFFFF, rng.randrange(50000, 0x10000)]) if high \
                    else rng.randrange(0x10000)
                if rng.random() < 0.2:
                    pt = rng.randrange(3000)
                beats.append(jet(pt, rng.randrange(-1024, 1024), rng.randrange(1024)))
                while rng.random() < 0.15:
                    beats.append(bubble())
            beats.append(end(rng))
            while rng.random() < 0.2:
                beats.append(bubble())
        segments.append((cfg, beats))
    await start(dut, rng)
    await run_stream(dut, segments, rng, max_cycles=20000)


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def reset_in_event(dut):
    """A reset in mid-event clears the sums, and an END right after release gives zero sums."""
    rng = random.Random(36)
    cfg = config(rng)
    await start(dut, rng)
    await run_stream(dut, [(cfg, [jet(60000, 0, 0) for _ in range(20)])], rng, max_cycles=60)
    await FallingEdge(dut.clk_i)
    dut.rst_ni.value = 0
    for _ in range(3):
        await FallingEdge(dut.clk_i)
        assert int(dut.sum_valid_o.value) == 0, "summary valid in reset"
    beats = [end(rng), jet(9, 0, 0), end(rng)]
    await run_stream(dut, [(cfg, beats)], rng, max_cycles=60, release=True)
