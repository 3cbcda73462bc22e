import random
import zlib

import cocotb
from cocotb.clock import Clock
from cocotb.handle import Immediate
from cocotb.triggers import FallingEdge, RisingEdge, Timer

TIMEOUT_US = 400
SLOT = 72
RECORD_LATENCY = 150
DEFAULT_CONFIG = {"jet_radius2": 10486, "jet_seed_pt": 8, "jet_limit": 16, "jet_area": 32,
                  "tau_seed_pt": 8, "tau_signal_radius2": 656, "tau_isolation_radius2": 10486,
                  "tau_limit": 8}
JET_AREA_ADDR = 0x01C
COUNTER_ADDR = 0x040


# WORDS

def header_word(bx, event_number, rho, vertices):
    return (0b10 << 62) | (bx << 44) | (event_number << 20) | (rho << 8) | vertices


def cand_word(cand):
    return ((0b01 << 62) | (cand["pid"] << 37) | (cand["phi"] << 27)
            | ((cand["eta"] & 0x7FF) << 16) | cand["pt"])


def trailer_word(count, crc):
    return (0b11 << 62) | (count << 32) | crc


def crc32(words):
    return zlib.crc32(b"".join(w.to_bytes(8, "little") for w in words))


# REFERENCE SEARCH

def distance2(cand, seed):
    a = min(abs(cand["eta"] - seed["eta"]), 256)
    dphi = (cand["phi"] - seed["phi"]) % 1024
    m = abs(dphi - 1024 if dphi >= 512 else dphi)
    b = min((25 * m + 8) >> 4, 256)
    return min(a * a + b * b, 131071)


def find_jets(cells, config):
    clustered = [False] * len(cells)
    jets = []
    for _ in range(config["jet_limit"]):
        seed = next((i for i, c in enumerate(cells)
                     if not clustered[i] and c["pt"] >= config["jet_seed_pt"]), None)
        if seed is None:
            break
        members = [i for i, c in enumerate(cells) if not clustered[i]
                   and (i == seed or distance2(c, cells[seed]) < config["jet_radius2"])]
        total = sum(cells[i]["pt"] for i in members)
        for i in members:
            clustered[i] = True
        jets.append({"pt": min(total, 0xFFFF), "saturated": int(total >= 0xFFFF),
                     "members": len(members), "eta": cells[seed]["eta"],
                     "phi": cells[seed]["phi"]})
    return jets


def find_taus(cells, config):
    in_tau = [False] * len(cells)
    taus = []
    for _ in range(config["tau_limit"]):
        seed = next((i for i, c in enumerate(cells) if not in_tau[i] and c["pid"] in (0, 1)
                     and c["pt"] >= config["tau_seed_pt"]), None)
        if seed is None:
            break
        signal = [i for i, c in enumerate(cells) if not in_tau[i]
                  and (i == seed or distance2(c, cells[seed]) < config["tau_signal_radius2"])]
        isolation = [i for i, c in enumerate(cells) if i not in signal
                     and distance2(c, cells[seed]) < config["tau_isolation_radius2"]]
        total = sum(cells[i]["pt"] for i in signal)
        iso = sum(cells[i]["pt"] for i in isolation)
        for i in signal:
            in_tau[i] = True
        taus.append({"pt": min(total, 0xFFFF), "isolation": min(iso, 0xFFFF),
                     "saturated": int(total >= 0xFFFF or iso >= 0xFFFF),
                     "charged": min(15, sum(cells[i]["pid"] in (0, 1, 2) for i in signal)),
                     "neutral": min(15, sum(cells[i]["pid"] in (3, 4) for i in signal)),
                     "eta": cells[seed]["eta"], "phi": cells[seed]["phi"]})
    return taus


def expected_records(event, config):
    """Jet and tau record words of one complete event, from the specification."""
    cells = sorted(enumerate(event["cands"]), key=lambda item: (-item[1]["pt"], item[0]))
    cells = [c for _, c in cells[:64]]
    jets = find_jets(cells, config)
    taus = find_taus(cells, config)
    header = header_word(event["bx"], event["event_number"], event["rho"], event["vertices"])
    jet_words = [header]
    for jet in jets:
        jet_words.append((0b01 << 62) | (jet["saturated"] << 52) | (jet["members"] << 45)
                         | (config["jet_area"] << 37) | (jet["phi"] << 27)
                         | ((jet["eta"] & 0x7FF) << 16) | jet["pt"])
    jet_words.append(trailer_word(len(jets), crc32(jet_words)))
    tau_words = []
    for tau in taus:
        tau_words.append((0b01 << 62) | (tau["saturated"] << 61) | (tau["neutral"] << 57)
                         | (tau["charged"] << 53) | (tau["isolation"] << 37) | (tau["phi"] << 27)
                         | ((tau["eta"] & 0x7FF) << 16) | tau["pt"])
    received = min(len(event["cands"]), 127)
    flags = ((int(event.get("crc_error", False)) << 2) | (int(event.get("count_error", False)) << 1)
             | int(len(event["cands"]) > 64))
    tau_words.append((0b11 << 62) | (flags << 58) | (event["bx"] << 46)
                     | (event["event_number"] << 22) | (received << 15) | (len(jets) << 10)
                     | (len(taus) << 6))
    return jet_words, tau_words


def event_words(event):
    words = [header_word(event["bx"], event["event_number"], event["rho"], event["vertices"])]
    words += [cand_word(c) for c in event["cands"]]
    crc = crc32(words) ^ (0x1 if event.get("crc_error") else 0)
    count = len(event["cands"]) + (1 if event.get("count_error") else 0)
    return words + [trailer_word(min(count, 127), crc)]


def random_cand(rng, eta=None, phi=None, spread=60):
    base_eta = rng.randrange(-700, 700) if eta is None else eta
    base_phi = rng.randrange(1024) if phi is None else phi
    return {"pt": rng.choice([rng.randrange(0, 12), rng.randrange(8, 2000)]),
            "eta": max(-1024, min(1023, base_eta + rng.randrange(-spread, spread + 1))),
            "phi": (base_phi + rng.randrange(-spread, spread + 1)) % 1024,
            "pid": rng.randrange(5)}


# BENCH

class TopBench:
    def __init__(self, dut):
        self.dut = dut
        self.edge = 0
        self.stream = {}
        self.seen = {"jet": {}, "tau": {}}

    async def start(self):
        dut = self.dut
        dut.rst_ni.value = Immediate(0)
        dut.clk_i.value = Immediate(0)
        for name in ("s_axis_cand_tvalid_i", "s_axis_cand_tdata_i", "s_axis_cand_tlast_i",
                     "apb_psel_i", "apb_penable_i", "apb_pwrite_i", "apb_paddr_i",
                     "apb_pwdata_i", "apb_pstrb_i", "apb_pprot_i"):
            getattr(dut, name).value = 0
        await Timer(1, unit="ns")
        cocotb.start_soon(self._count())
        cocotb.start_soon(self._drive())
        cocotb.start_soon(Clock(dut.clk_i, 2, unit="ns").start(start_high=False))
        for _ in range(4):
            await FallingEdge(dut.clk_i)
            assert int(dut.m_axis_jet_tvalid_o.value) == 0
            assert int(dut.m_axis_tau_tvalid_o.value) == 0
        dut.rst_ni.value = 1

    async def _count(self):
        while True:
            await RisingEdge(self.dut.clk_i)
            self.edge += 1

    async def _drive(self):
        """Drives the input word sampled at the next edge and records the words sent."""
        dut = self.dut
        while True:
            await FallingEdge(dut.clk_i)
            for name in ("jet", "tau"):
                if int(getattr(dut, f"m_axis_{name}_tvalid_o").value):
                    self.seen[name][self.edge + 1] = (
                        int(getattr(dut, f"m_axis_{name}_tdata_o").value),
                        int(getattr(dut, f"m_axis_{name}_tuser_o").value),
                        int(getattr(dut, f"m_axis_{name}_tlast_o").value))
            word = self.stream.pop(self.edge + 1, None)
            dut.s_axis_cand_tvalid_i.value = int(word is not None)
            dut.s_axis_cand_tdata_i.value = word[0] if word else 0
            dut.s_axis_cand_tlast_i.value = word[1] if word else 0

    def send(self, first_edge, words, gaps=()):
        """Places the words at consecutive edges from first_edge, skipping the gap edges."""
        edge = first_edge
        placed = []
        for k, word in enumerate(words):
            while edge in gaps:
                edge += 1
            self.stream[edge] = (word, int(k == len(words) - 1))
            placed.append(edge)
            edge += 1
        return placed

    async def apb(self, write, addr, data=0):
        dut = self.dut
        await FallingEdge(dut.clk_i)
        dut.apb_psel_i.value = 1
        dut.apb_pwrite_i.value = int(write)
        dut.apb_paddr_i.value = addr
        dut.apb_pwdata_i.value = data
        dut.apb_pstrb_i.value = 0xF
        await FallingEdge(dut.clk_i)
        dut.apb_penable_i.value = 1
        await FallingEdge(dut.clk_i)
        assert int(dut.apb_pready_o.value) == 1
        rdata = int(dut.apb_prdata_o.value)
        assert int(dut.apb_pslverr_o.value) == 0
        await FallingEdge(dut.clk_i)
        dut.apb_psel_i.value = 0
        dut.apb_penable_i.value = 0
        return rdata

    async def until(self, edge):
        while self.edge < edge:
            await FallingEdge(self.dut.clk_i)


def check_records(bench, expected):
    """expected: header edge -> (jet words, tau words, bx). Every word at its exact edge."""
    errors = []
    for name, index in (("jet", 0), ("tau", 1)):
        want = {}
        for t_h, records in expected.items():
            words = records[index]
            for k, word in enumerate(words):
                want[t_h + RECORD_LATENCY + k] = (word, records[2], int(k == len(words) - 1))
        seen = bench.seen[name]
        for edge in sorted(set(want) | set(seen)):
            if want.get(edge) != seen.get(edge):
                got = seen.get(edge)
                exp = want.get(edge)
                errors.append(f"{name} edge {edge}: got {got and hex(got[0])} {got and got[1:]}, "
                              f"want {exp and hex(exp[0])} {exp and exp[1:]}")
    bench.dut._log.info("%d jet and %d tau words compared", len(bench.seen["jet"]),
                        len(bench.seen["tau"]))
    for line in errors[:12]:
        bench.dut._log.error(line)
    assert not errors, f"{len(errors)} record words differ"


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def smoke_events(dut):
    """A few events through the whole finder, each record word checked at its edge."""
    rng = random.Random(31)
    tb = TopBench(dut)
    await tb.start()
    config = dict(DEFAULT_CONFIG)
    await tb.apb(True, JET_AREA_ADDR, 40)
    config["jet_area"] = 40

    clusters = [
        {"pt": 100, "eta": 0, "phi": 0, "pid": 0},
        {"pt": 50, "eta": 20, "phi": 5, "pid": 3},
        {"pt": 80, "eta": 300, "phi": 200, "pid": 1},
        {"pt": 4, "eta": 0, "phi": 1000, "pid": 4},
        {"pt": 0xFFFF, "eta": -500, "phi": 512, "pid": 2},
        {"pt": 30, "eta": -10, "phi": 2, "pid": 1},
        {"pt": 7, "eta": 310, "phi": 190, "pid": 0},
    ]
    events = [
        {"cands": clusters},
        {"cands": []},
        {"cands": [random_cand(rng, 100, 100) for _ in range(12)], "crc_error": True},
        {"cands": [random_cand(rng, spread=300) for _ in range(40)], "count_error": True},
        {"cands": [random_cand(rng, 0, 0, spread=20) for _ in range(64)]},
        {"cands": [random_cand(rng, spread=200) for _ in range(68)]},
        {"cands": [random_cand(rng, -200, 900, spread=40) for _ in range(3)]},
    ]
    expected = {}
    slot = tb.edge + 10
    for number, event in enumerate(events):
        event.update(bx=0x100 + number, event_number=0x1000 + number, rho=number * 7,
                     vertices=number + 1)
        words = event_words(event)
        # the last two slots put the header late and early, so two headers come close
        offset = {5: SLOT - len(words), 6: 0}.get(number, rng.randrange(SLOT - len(words) - 1))
        gaps = {slot + offset + 5, slot + offset + 6} if number == 3 else set()
        edges = tb.send(slot + offset, words, gaps)
        assert edges[-1] < slot + SLOT
        jet_words, tau_words = expected_records(event, config)
        expected[edges[0]] = (jet_words, tau_words, event["bx"])
        slot += SLOT
    await tb.until(slot + RECORD_LATENCY + 30)
    check_records(tb, expected)

    counters = [await tb.apb(False, COUNTER_ADDR + 4 * k) for k in range(6)]
    assert counters == [0, 0, 1, 1, 1, 0], f"counters {counters}"
