import random

import cocotb
from cocotb.clock import Clock
from cocotb.handle import Immediate
from cocotb.triggers import FallingEdge, Timer

# Ports of rjec_cone_jet_engine, as the search drives them:
#
#   start_i     one-cycle pulse before the hand-off edge h; cells_i, seeds_i,
#               radius2_i and limit_i hold the event from edge h on
#   entry_i     results-queue entry of the event, taken with start_i
#   cells_i     the 64 sorted cells (cell_t), index 0 in the low bits
#   seeds_i     valid cells with pt >= JET_SEED_PT
#   radius2_i   JET_RADIUS2
#   limit_i     JET_LIMIT, 1 to 16
#   write_o     jet_write_t; jet i is presented after edge h + 8 + 4i, for
#               every i from 0 to 15, with found = 0 past the last seed
#   done_o      with the write of jet 15
#   busy_o      the buffer is read in this cycle

CELLS = 64
JETS = 16
FIRST_WRITE = 8
ITERATION = 4
SEARCH_CYCLES = 66
PT_MAX = 0xFFFF
DR2_MAX = 131071
TIMEOUT_US = 2000

CELL_BITS = 41
WRITE_FIELDS = [("valid", 1), ("entry", 2), ("index", 4), ("found", 1), ("saturated", 1),
                ("members", 7), ("phi", 10), ("eta", 11), ("pt", 16)]


# REFERENCE
def signed(value, width):
    value &= (1 << width) - 1
    return value - (1 << width) if value >> (width - 1) else value


def distance2(cand, seed):
    a = min(abs(cand["eta"] - seed["eta"]), 256)
    dphi = signed(cand["phi"] - seed["phi"], 10)
    b = min((25 * abs(dphi) + 8) >> 4, 256)
    return min(a * a + b * b, DR2_MAX)


def find_jets(cells, seed_pt, radius2, limit):
    """Jets of one event in seed order as dicts; None for an iteration without a seed."""
    clustered = [False] * len(cells)
    jets = []
    for iteration in range(JETS):
        seed = None
        if iteration < limit:
            for k, cell in enumerate(cells):
                if cell["valid"] and not clustered[k] and cell["pt"] >= seed_pt:
                    seed = k
                    break
        if seed is None:
            jets.append(None)
            continue
        members = [k for k, cell in enumerate(cells)
                   if k == seed or (cell["valid"] and not clustered[k]
                                    and distance2(cell, cells[seed]) < radius2)]
        for k in members:
            clustered[k] = True
        total = sum(cells[k]["pt"] for k in members)
        jets.append({"pt": min(total, PT_MAX), "saturated": int(total >= PT_MAX),
                     "members": len(members), "eta": cells[seed]["eta"],
                     "phi": cells[seed]["phi"]})
    return jets


def expected_writes(jets, entry):
    writes = []
    for index, jet in enumerate(jets):
        fields = {"valid": 1, "entry": entry, "index": index, "found": 0, "saturated": 0,
                  "members": 0, "phi": 0, "eta": 0, "pt": 0}
        if jet is not None:
            fields.update(jet)
            fields["found"] = 1
        writes.append(fields)
    return writes


# PACKING
def pack_cells(cells):
    bits = 0
    for k, cell in enumerate(cells):
        word = ((cell["valid"] << 40) | (cell["pid"] << 37) | (cell["phi"] << 27)
                | ((cell["eta"] & 0x7FF) << 16) | cell["pt"])
        bits |= word << (CELL_BITS * k)
    return bits


def unpack_write(bits):
    fields = {}
    offset = sum(width for _, width in WRITE_FIELDS)
    for name, width in WRITE_FIELDS:
        offset -= width
        fields[name] = (bits >> offset) & ((1 << width) - 1)
    fields["eta"] = signed(fields["eta"], 11)
    return fields


# STIMULUS
def cand(pt, eta=0, phi=0, pid=0):
    return {"valid": 1, "pt": pt, "eta": eta, "phi": phi & 0x3FF, "pid": pid}


def empty(rng):
    """An empty cell with random contents, which the search must ignore."""
    return {"valid": 0, "pt": rng.randrange(1 << 16), "eta": rng.randrange(-1024, 1024),
            "phi": rng.randrange(1024), "pid": rng.randrange(8)}


def sorted_cells(rng, cands):
    """The sorter's view: highest pt first, ties in arrival order, empty cells last."""
    ranked = sorted(cands, key=lambda c: -c["pt"])[:CELLS]
    return ranked + [empty(rng) for _ in range(CELLS - len(ranked))]


def event(rng, cands, seed_pt=8, radius2=10486, limit=16, entry=None):
    return {"cells": sorted_cells(rng, cands), "seed_pt": seed_pt, "radius2": radius2,
            "limit": limit, "entry": rng.randrange(4) if entry is None else entry}


def random_event(rng):
    centers = [(rng.randrange(-900, 900), rng.randrange(1024)) for _ in range(rng.randrange(1, 20))]
    spread = rng.choice([4, 30, 80, 200])
    cands = []
    for _ in range(rng.choice([0, 1, 5, 20, 40, 63, 64, 64, 70])):
        eta, phi = rng.choice(centers)
        pt = rng.choice([rng.randrange(16), rng.randrange(400), rng.randrange(1 << 16),
                         PT_MAX, 8, 7])
        cands.append(cand(pt, max(-1024, min(1023, eta + rng.randrange(-spread, spread + 1))),
                          phi + rng.randrange(-spread, spread + 1), rng.randrange(5)))
    radius2 = rng.choice([0, 1, 656, 10486, 40000, PT_MAX, rng.randrange(1 << 16)])
    seed_pt = rng.choice([0, 8, 100, rng.randrange(1 << 16)])
    return event(rng, cands, seed_pt, radius2, rng.randrange(1, JETS + 1))


# BENCH
async def start(dut):
    # Reset and clock are set before the first evaluation, so that no edge at
    # time 0 meets unreset flops with reset released.
    dut.rst_ni.value = Immediate(0)
    dut.clk_i.value = Immediate(0)
    dut.start_i.value = 0
    dut.entry_i.value = 0
    dut.cells_i.value = 0
    dut.seeds_i.value = 0
    dut.radius2_i.value = 0
    dut.limit_i.value = 1
    await Timer(1, unit="ns")
    cocotb.start_soon(Clock(dut.clk_i, 2, unit="ns").start())
    for _ in range(4):
        await FallingEdge(dut.clk_i)
        assert int(dut.write_o.value) >> 52 == 0, "write valid in reset"
    dut.rst_ni.value = 1


def drive(dut, ev):
    cells = ev["cells"]
    seeds = sum(1 << k for k, c in enumerate(cells) if c["valid"] and c["pt"] >= ev["seed_pt"])
    dut.cells_i.value = pack_cells(cells)
    dut.seeds_i.value = seeds
    dut.radius2_i.value = ev["radius2"]
    dut.limit_i.value = ev["limit"]
    dut.entry_i.value = ev["entry"]


async def run_events(dut, events, gaps):
    """Starts each event after its gap and checks every write at its exact cycle."""
    expected = {}
    starts = []
    edge = 0
    for ev, gap in zip(events, gaps):
        edge += gap
        starts.append(edge)
        writes = expected_writes(find_jets(ev["cells"], ev["seed_pt"], ev["radius2"], ev["limit"]),
                                 ev["entry"])
        for index, write in enumerate(writes):
            expected[edge + FIRST_WRITE + ITERATION * index] = write
    last = max(expected) + 8
    errors = 0
    pending = list(zip(starts, events))
    for cycle in range(last + 1):
        # After the falling edge the outputs show the cycle after rising edge `cycle`.
        await FallingEdge(dut.clk_i)
        got = unpack_write(int(dut.write_o.value))
        done = int(dut.done_o.value)
        want = expected.get(cycle)
        if want is None:
            if got["valid"] or done:
                errors += 1
                dut._log.error(f"edge {cycle}: unexpected write {got} done={done}")
        elif got != want or done != int(want["index"] == JETS - 1):
            errors += 1
            if errors <= 10:
                dut._log.error(f"edge {cycle}: got  {got} done={done}")
                dut._log.error(f"edge {cycle}: want {want}")
        busy = int(dut.busy_o.value)
        searching = any(0 <= cycle - s <= SEARCH_CYCLES - 2 for s in starts)
        if busy != searching:
            errors += 1
            dut._log.error(f"edge {cycle}: busy={busy}, search {'on' if searching else 'off'}")
        dut.start_i.value = 0
        if pending and pending[0][0] == cycle + 1:
            drive(dut, pending.pop(0)[1])
            dut.start_i.value = 1
    assert errors == 0, f"{errors} cycles mismatched"
    return len(events)


def spaced(rng, count, tight=0.5):
    return [SEARCH_CYCLES if rng.random() < tight else SEARCH_CYCLES + rng.randrange(1, 40)
            for _ in range(count)]


# TESTS
@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def directed_events(dut):
    """Thresholds, radius boundaries, phi wrap and rounding, saturation, limits and full events."""
    rng = random.Random(31)
    events = [
        event(rng, []),
        event(rng, [cand(7)]),
        event(rng, [cand(8)]),
        event(rng, [cand(0), cand(0, eta=500)], seed_pt=0),
        # dR2 = 100 against radii 100 and 101
        event(rng, [cand(50), cand(20, eta=10)], radius2=100),
        event(rng, [cand(50), cand(20, eta=-10)], radius2=101),
        # phi wraps: 1020 against 3 is 7 apart, or b = 11
        event(rng, [cand(50, phi=1020), cand(20, phi=3)], radius2=121),
        event(rng, [cand(50, phi=1020), cand(20, phi=3)], radius2=122),
        # dphi = 8 rounds half up to b = 13
        event(rng, [cand(50, phi=100), cand(20, phi=108)], radius2=169),
        event(rng, [cand(50, phi=100), cand(20, phi=92)], radius2=170),
        # b saturates from m = 164, a from 256, and -512 is 512 away
        event(rng, [cand(50, phi=0), cand(20, phi=163), cand(21, phi=-163), cand(22, phi=164)],
              radius2=PT_MAX),
        event(rng, [cand(50, phi=0), cand(20, phi=512), cand(21, eta=255), cand(22, eta=256)],
              radius2=PT_MAX),
        event(rng, [cand(50, eta=-1024), cand(20, eta=1023), cand(21, eta=-769),
                    cand(22, eta=-768)], radius2=PT_MAX),
        # a radius of 0 keeps only the seed, even at the same place
        event(rng, [cand(50), cand(40), cand(30)], radius2=0, limit=2),
        # sums at and around saturation
        event(rng, [cand(0xFFFE), cand(1, eta=3)], radius2=100),
        event(rng, [cand(0xFFFE), cand(0, eta=3)], radius2=100),
        event(rng, [cand(PT_MAX)]),
        event(rng, [cand(PT_MAX, eta=5 * k) for k in range(64)], radius2=PT_MAX),
        # members below the seed threshold, and clustered cells left out of later jets
        event(rng, [cand(100), cand(1, eta=20), cand(90, eta=60), cand(2, eta=40)], seed_pt=50,
              radius2=1700),
        # 20 seeds far apart against limits 1, 5 and 16
        event(rng, [cand(100 + k, eta=-950 + 100 * k) for k in range(20)], limit=1),
        event(rng, [cand(100 + k, eta=-950 + 100 * k) for k in range(20)], limit=5),
        event(rng, [cand(100 + k, eta=-950 + 100 * k) for k in range(20)], limit=16),
        # equal pt keeps cell order, and all 64 in one jet
        event(rng, [cand(300, eta=k) for k in range(64)], radius2=PT_MAX, entry=3),
        event(rng, [cand(300, phi=16 * k) for k in range(64)], radius2=10486, entry=2),
    ]
    await start(dut)
    await run_events(dut, events, spaced(rng, len(events)))


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def random_events(dut):
    """Clustered random events with random thresholds, radii and limits, back to back."""
    rng = random.Random(32)
    events = [random_event(rng) for _ in range(200)]
    await start(dut)
    await run_events(dut, events, spaced(rng, len(events), tight=0.8))


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def reset_in_search(dut):
    """A reset during a search ends it without writes, and the next search runs whole."""
    rng = random.Random(33)
    await start(dut)
    first = random_event(rng)
    await run_events(dut, [first], [1])
    ev = event(rng, [cand(100 + k, eta=-950 + 100 * k) for k in range(20)])
    drive(dut, ev)
    dut.start_i.value = 1
    await FallingEdge(dut.clk_i)
    dut.start_i.value = 0
    for _ in range(20):
        await FallingEdge(dut.clk_i)
    dut.rst_ni.value = 0
    for _ in range(3):
        await FallingEdge(dut.clk_i)
        assert int(dut.write_o.value) >> 52 == 0, "write valid in reset"
    dut.rst_ni.value = 1
    for _ in range(SEARCH_CYCLES + 10):
        await FallingEdge(dut.clk_i)
        assert int(dut.write_o.value) >> 52 == 0, "write after reset"
        assert int(dut.busy_o.value) == 0, "search still running after reset"
    await run_events(dut, [random_event(rng), ev], [1, SEARCH_CYCLES])
