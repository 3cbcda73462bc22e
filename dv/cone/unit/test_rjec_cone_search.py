import random

import cocotb
from cocotb.clock import Clock
from cocotb.handle import Immediate
from cocotb.triggers import FallingEdge, Timer

from cone.unit.test_rjec_cone_jet_engine import (CELLS, FIRST_WRITE, ITERATION, JETS, PT_MAX,
                                                 SEARCH_CYCLES, cand, distance2, empty,
                                                 expected_writes, find_jets, pack_cells, signed,
                                                 sorted_cells, unpack_write)

TAUS = 8
TAU_COUNT_MAX = 15
CHARGED = (0, 1, 2)
NEUTRAL = (3, 4)
TAU_SEEDS = (0, 1)
TIMEOUT_US = 3000

JET_WRITE_BITS = 53
TAU_WRITE_FIELDS = [("valid", 1), ("entry", 2), ("index", 3), ("found", 1), ("saturated", 1),
                    ("neutral", 4), ("charged", 4), ("isolation", 16), ("phi", 10), ("eta", 11),
                    ("pt", 16)]
CONFIG_FIELDS = [("jet_radius2", 16), ("jet_seed_pt", 16), ("jet_limit", 5), ("jet_area", 8),
                 ("tau_seed_pt", 16), ("tau_signal_radius2", 16), ("tau_isolation_radius2", 16),
                 ("tau_limit", 4)]
RESET_CONFIG = {"jet_radius2": 10486, "jet_seed_pt": 8, "jet_limit": 16, "jet_area": 32,
                "tau_seed_pt": 8, "tau_signal_radius2": 656, "tau_isolation_radius2": 10486,
                "tau_limit": 8}


# REFERENCE
def find_taus(cells, seed_pt, signal_radius2, isolation_radius2, limit):
    """Taus of one event in seed order as dicts; None for an iteration without a seed."""
    in_tau = [False] * len(cells)
    taus = []
    for iteration in range(TAUS):
        seed = None
        if iteration < limit:
            for k, cell in enumerate(cells):
                if (cell["valid"] and not in_tau[k] and cell["pid"] in TAU_SEEDS
                        and cell["pt"] >= seed_pt):
                    seed = k
                    break
        if seed is None:
            taus.append(None)
            continue
        distances = [distance2(cell, cells[seed]) for cell in cells]
        signal = [k for k, cell in enumerate(cells)
                  if k == seed or (cell["valid"] and not in_tau[k]
                                   and distances[k] < signal_radius2)]
        isolation = [k for k, cell in enumerate(cells)
                     if cell["valid"] and k not in signal and distances[k] < isolation_radius2]
        for k in signal:
            in_tau[k] = True
        total = sum(cells[k]["pt"] for k in signal)
        around = sum(cells[k]["pt"] for k in isolation)
        taus.append({
            "pt": min(total, PT_MAX), "isolation": min(around, PT_MAX),
            "saturated": int(total >= PT_MAX or around >= PT_MAX),
            "charged": min(sum(cells[k]["pid"] in CHARGED for k in signal), TAU_COUNT_MAX),
            "neutral": min(sum(cells[k]["pid"] in NEUTRAL for k in signal), TAU_COUNT_MAX),
            "eta": cells[seed]["eta"], "phi": cells[seed]["phi"]})
    return taus


def expected_tau_writes(taus, entry):
    writes = []
    for index, tau in enumerate(taus):
        fields = {"valid": 1, "entry": entry, "index": index, "found": 0, "saturated": 0,
                  "neutral": 0, "charged": 0, "isolation": 0, "phi": 0, "eta": 0, "pt": 0}
        if tau is not None:
            fields.update(tau)
            fields["found"] = 1
        writes.append(fields)
    return writes


# PACKING
def pack_config(config):
    bits = 0
    for name, width in CONFIG_FIELDS:
        bits = (bits << width) | (config[name] & ((1 << width) - 1))
    return bits


def unpack_tau_write(bits):
    fields = {}
    offset = sum(width for _, width in TAU_WRITE_FIELDS)
    for name, width in TAU_WRITE_FIELDS:
        offset -= width
        fields[name] = (bits >> offset) & ((1 << width) - 1)
    fields["eta"] = signed(fields["eta"], 11)
    return fields


def handoff(valid, search, entry):
    return (valid << 3) | (search << 2) | entry


# STIMULUS
def random_config(rng):
    config = {name: rng.randrange(1 << width) for name, width in CONFIG_FIELDS}
    config["jet_limit"] = rng.randrange(1, JETS + 1)
    config["tau_limit"] = rng.randrange(1, TAUS + 1)
    for name in ("jet_radius2", "tau_signal_radius2", "tau_isolation_radius2"):
        config[name] = rng.choice([0, 656, 2000, 10486, 30000, PT_MAX, config[name]])
    for name in ("jet_seed_pt", "tau_seed_pt"):
        config[name] = rng.choice([0, 8, 200, config[name]])
    return config


def random_cells(rng):
    centers = [(rng.randrange(-900, 900), rng.randrange(1024)) for _ in range(rng.randrange(1, 12))]
    spread = rng.choice([3, 20, 60, 150])
    cands = []
    for _ in range(rng.choice([0, 1, 8, 30, 64, 64, 80])):
        eta, phi = rng.choice(centers)
        pt = rng.choice([rng.randrange(16), rng.randrange(500), rng.randrange(1 << 16), PT_MAX])
        cands.append(cand(pt, max(-1024, min(1023, eta + rng.randrange(-spread, spread + 1))),
                          phi + rng.randrange(-spread, spread + 1), rng.randrange(5)))
    return sorted_cells(rng, cands)


def junk_cells(rng):
    return pack_cells([empty(rng) if rng.random() < 0.5 else
                       cand(rng.randrange(1 << 16), rng.randrange(-1024, 1024),
                            rng.randrange(1024), rng.randrange(5)) for _ in range(CELLS)])


# BENCH
async def start(dut):
    # Reset and clock are set before the first evaluation, so that no edge at
    # time 0 meets unreset flops with reset released.
    dut.rst_ni.value = Immediate(0)
    dut.clk_i.value = Immediate(0)
    dut.handoff_i.value = 0
    dut.cells_i.value = 0
    dut.config_i.value = pack_config(RESET_CONFIG)
    await Timer(1, unit="ns")
    cocotb.start_soon(Clock(dut.clk_i, 2, unit="ns").start())
    for _ in range(4):
        await FallingEdge(dut.clk_i)
        assert not quiet_errors(dut), "write or done in reset"
    dut.rst_ni.value = 1


def quiet_errors(dut):
    return (int(dut.jet_write_o.value) >> (JET_WRITE_BITS - 1)
            or int(dut.tau_write_o.value) >> 68 or int(dut.done_o.value))


class Schedule:
    """Expected writes, done pulses and occupancy for hand-offs at known edges."""

    def __init__(self):
        self.jets = {}
        self.taus = {}
        self.done = {}
        self.handoffs = []

    def add(self, edge, cells, config, entry):
        self.handoffs.append(edge)
        jets = find_jets(cells, config["jet_seed_pt"], config["jet_radius2"], config["jet_limit"])
        taus = find_taus(cells, config["tau_seed_pt"], config["tau_signal_radius2"],
                         config["tau_isolation_radius2"], config["tau_limit"])
        for index, write in enumerate(expected_writes(jets, entry)):
            self.jets[edge + FIRST_WRITE + ITERATION * index] = write
        for index, write in enumerate(expected_tau_writes(taus, entry)):
            self.taus[edge + FIRST_WRITE + ITERATION * index] = write
        self.done[edge + FIRST_WRITE + ITERATION * (JETS - 1)] = entry

    def free(self, edge):
        """The search is free at edge when no hand-off took place at edge - 65 to edge - 1."""
        return not any(0 < edge - h < SEARCH_CYCLES for h in self.handoffs)

    def last(self):
        return max(self.done) if self.done else 0


def check_cycle(dut, schedule, edge, log):
    """Compares the outputs after edge with the schedule and returns the number of errors."""
    errors = 0
    jet = unpack_write(int(dut.jet_write_o.value))
    tau = unpack_tau_write(int(dut.tau_write_o.value))
    done = int(dut.done_o.value)
    for name, got, want in (("jet", jet, schedule.jets.get(edge)),
                            ("tau", tau, schedule.taus.get(edge))):
        if want is None and got["valid"]:
            errors += 1
            log.error(f"edge {edge}: unexpected {name} write {got}")
        elif want is not None and got != want:
            errors += 1
            log.error(f"edge {edge}: {name} got  {got}")
            log.error(f"edge {edge}: {name} want {want}")
    want_done = schedule.done.get(edge)
    if done != (want_done is not None) or (done and int(dut.done_entry_o.value) != want_done):
        errors += 1
        log.error(f"edge {edge}: done={done} entry={int(dut.done_entry_o.value)}, "
                  f"want {want_done}")
    free = int(dut.search_free_o.value)
    if free != schedule.free(edge + 1):
        errors += 1
        log.error(f"edge {edge}: search_free_o={free} before edge {edge + 1}")
    return errors


async def run(dut, rng, plan, tail=80, complete=True, max_errors=10):
    """Drives a plan of (edge, kind, cells, config, entry) and checks every cycle.

    kind is "search" for a hand-off or "drop" for an age drop. Between plan
    entries cells_i and config_i take random values, as the sorter and the
    registers may change them at any time.
    """
    schedule = Schedule()
    by_edge = {item[0]: item for item in plan}
    end = max(by_edge) + tail
    errors = 0
    for cycle in range(end):
        await FallingEdge(dut.clk_i)
        errors += check_cycle(dut, schedule, cycle, dut._log)
        if errors > max_errors:
            break
        item = by_edge.get(cycle + 1)
        if item is None:
            dut.handoff_i.value = handoff(0, rng.randrange(2), rng.randrange(4))
            dut.cells_i.value = junk_cells(rng) if rng.random() < 0.3 else 0
            dut.config_i.value = pack_config(random_config(rng))
            continue
        edge, kind, cells, config, entry = item
        assert schedule.free(edge), "plan hands off while the search is busy"
        dut.handoff_i.value = handoff(1, int(kind == "search"), entry)
        dut.cells_i.value = pack_cells(cells)
        dut.config_i.value = pack_config(config)
        if kind == "search":
            schedule.add(edge, cells, config, entry)
    assert errors == 0, f"{errors} cycles mismatched"
    if complete:
        assert end > schedule.last(), "plan ends before its last write"


def plan_of(rng, events, first=2, tight=0.6, drops=0.2):
    """Hand-offs 66 edges apart or more, with age drops in some of the free cycles."""
    plan = []
    edge = first
    for cells, config in events:
        if rng.random() < drops:
            plan.append((edge, "drop", random_cells(rng), random_config(rng), rng.randrange(4)))
            edge += rng.randrange(1, 4)
        plan.append((edge, "search", cells, config, rng.randrange(4)))
        edge += SEARCH_CYCLES if rng.random() < tight else SEARCH_CYCLES + rng.randrange(1, 30)
    return plan


def with_config(**fields):
    config = dict(RESET_CONFIG)
    config.update(fields)
    return config


# TESTS
@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def directed_events(dut):
    """Tau seed filter, signal and isolation cones, count and sum saturation, limits, and jets."""
    rng = random.Random(41)
    close = [cand(100, pid=0), cand(60, eta=5, pid=3), cand(50, eta=-5, pid=2),
             cand(40, phi=30, pid=4), cand(30, eta=90, pid=1), cand(20, eta=-150, pid=3)]
    events = [
        (sorted_cells(rng, []), with_config()),
        # muons, photons and neutral hadrons never seed a tau, but still join it
        (sorted_cells(rng, [cand(900, pid=2), cand(800, pid=3), cand(700, pid=4)]),
         with_config()),
        (sorted_cells(rng, [cand(900, pid=2), cand(7, eta=3, pid=0), cand(8, eta=200, pid=1)]),
         with_config()),
        (sorted_cells(rng, close), with_config()),
        (sorted_cells(rng, close), with_config(tau_signal_radius2=26, tau_isolation_radius2=25)),
        (sorted_cells(rng, close), with_config(tau_signal_radius2=0, tau_isolation_radius2=PT_MAX)),
        (sorted_cells(rng, close), with_config(tau_limit=1, jet_limit=1, tau_seed_pt=0,
                                               jet_seed_pt=0, tau_signal_radius2=0)),
        # an earlier tau's members sit in a later tau's isolation cone
        (sorted_cells(rng, [cand(100, pid=0), cand(90, eta=40, pid=1), cand(10, eta=20, pid=3)]),
         with_config(tau_signal_radius2=500, tau_isolation_radius2=2000)),
        # 20 charged and 20 neutral members count to 15 each
        (sorted_cells(rng, [cand(50 + k, eta=k, pid=k % 5) for k in range(40)]),
         with_config(tau_signal_radius2=PT_MAX)),
        # sums saturate on the signal and on the isolation side
        (sorted_cells(rng, [cand(0xFFFE, pid=0), cand(1, eta=3, pid=3)]),
         with_config(tau_signal_radius2=100)),
        (sorted_cells(rng, [cand(100, pid=1), cand(0xFFF0, eta=60, pid=3), cand(0xF, eta=70)]),
         with_config(tau_signal_radius2=100)),
        (sorted_cells(rng, [cand(100, pid=1), cand(0xFFF0, eta=60, pid=3), cand(0xE, eta=70)]),
         with_config(tau_signal_radius2=100)),
        # more tau seeds than the limit, far apart
        (sorted_cells(rng, [cand(100 + k, eta=-950 + 100 * k, pid=k % 2) for k in range(20)]),
         with_config(tau_limit=8)),
        (sorted_cells(rng, [cand(100 + k, eta=-950 + 100 * k, pid=k % 2) for k in range(20)]),
         with_config(tau_limit=3, jet_limit=7)),
        (sorted_cells(rng, [cand(300, eta=k, pid=k % 5) for k in range(64)]),
         with_config(jet_radius2=PT_MAX, tau_isolation_radius2=PT_MAX)),
    ]
    await start(dut)
    await run(dut, rng, plan_of(rng, events))


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def random_events(dut):
    """Random events and registers, hand-offs as close as the search allows, and age drops."""
    rng = random.Random(42)
    events = [(random_cells(rng), random_config(rng)) for _ in range(150)]
    await start(dut)
    await run(dut, rng, plan_of(rng, events, tight=0.7, drops=0.3))


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def reset_in_search(dut):
    """A reset during a search ends it and frees the search at once."""
    rng = random.Random(43)
    await start(dut)
    plan = [(1, "search", random_cells(rng), random_config(rng), 1)]
    await run(dut, rng, plan, tail=30, complete=False)
    dut.rst_ni.value = 0
    for _ in range(3):
        await FallingEdge(dut.clk_i)
        assert not quiet_errors(dut), "write or done in reset"
    dut.rst_ni.value = 1
    for _ in range(3):
        await FallingEdge(dut.clk_i)
        assert not quiet_errors(dut), "write or done after reset"
        assert int(dut.search_free_o.value) == 1, "search busy after reset"
    events = [(random_cells(rng), random_config(rng)) for _ in range(3)]
    await run(dut, rng, plan_of(rng, events, first=1, tight=1.0, drops=0.0))
