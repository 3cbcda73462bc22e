import zlib

import cocotb
from cocotb.clock import Clock
from cocotb.handle import Immediate
from cocotb.triggers import FallingEdge, RisingEdge, Timer

from puw.model.reference import Inputs, simulate

TIMEOUT_US = 200
LATENCY = 112
SLOT = 72
USED = 64
WINDOW = 20
WEIGHT_ONE = 128
MASK64 = (1 << 64) - 1


# WORDS

def header_word(bx, event_number):
    return (0b10 << 62) | (bx << 44) | (event_number << 20)


def cand_word(cand):
    return ((0b01 << 62) | ((cand["z0"] & 0x3FF) << 40) | (cand["pid"] << 37)
            | (cand["phi"] << 27) | ((cand["eta"] & 0x7FF) << 16) | cand["pt"])


def trailer_word(count, crc):
    return (0b11 << 62) | (count << 32) | crc


def crc32(words):
    return zlib.crc32(b"".join(w.to_bytes(8, "little") for w in words))


def kind_of(word):
    return word >> 62


def charged(cand):
    return cand["pid"] <= 2


# VERTEX AND RECORD

def find_vertex(cands):
    """Vertex of the used charged candidates, or None."""
    bins = [0] * 64
    for cand in cands[:USED]:
        if charged(cand):
            bins[(cand["z0"] + 512) >> 4] += min(cand["pt"], 1023)
    if not any(bins):
        return None
    sums = [sum(bins[j] for j in (i - 1, i, i + 1) if 0 <= j < 64) for i in range(64)]
    best = max(range(64), key=lambda i: (sums[i], bins[i], -i))
    return {"bin": best, "z": 16 * best - 504, "window_sum": sums[best]}


def associated(cand, vertex):
    return vertex is not None and charged(cand) and abs(cand["z0"] - vertex["z"]) <= WINDOW


def record_word(event, vertex, assoc, dropped, neutrals, flags):
    z = vertex["z"] & 0x3FF if vertex else 0
    vbin = vertex["bin"] if vertex else 0
    window_sum = vertex["window_sum"] if vertex else 0
    return ((event["bx"] << 84) | (event["event_number"] << 60) | (z << 50) | (vbin << 44)
            | (window_sum << 28) | (assoc << 21) | (dropped << 14) | (neutrals << 7)
            | (int(vertex is None) << 3) | flags)


def event_words(event):
    words = [header_word(event["bx"], event["event_number"])]
    words += [cand_word(c) for c in event["cands"]]
    crc = crc32(words) ^ (1 if event.get("crc_error") else 0)
    return words + [trailer_word(len(event["cands"]), crc)]


# BENCH

class TopBench:
    def __init__(self, dut):
        self.dut = dut
        self.edge = 0
        self.stream = {}
        self.sent = {}
        self.seen = {"cand": {}, "vtx": {}}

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
            assert int(dut.m_axis_cand_tvalid_o.value) == 0
            assert int(dut.m_axis_vtx_tvalid_o.value) == 0
        dut.rst_ni.value = 1

    async def _count(self):
        while True:
            await RisingEdge(self.dut.clk_i)
            self.edge += 1

    async def _drive(self):
        """Drives the word sampled at the next edge and records what the sinks sample there."""
        dut = self.dut
        while True:
            await FallingEdge(dut.clk_i)
            for name in ("cand", "vtx"):
                if int(getattr(dut, f"m_axis_{name}_tvalid_o").value):
                    self.seen[name][self.edge + 1] = (
                        int(getattr(dut, f"m_axis_{name}_tdata_o").value),
                        int(getattr(dut, f"m_axis_{name}_tuser_o").value),
                        int(getattr(dut, f"m_axis_{name}_tlast_o").value))
            word = self.stream.pop(self.edge + 1, None)
            if word is not None:
                self.sent[self.edge + 1] = word
            dut.s_axis_cand_tvalid_i.value = int(word is not None)
            dut.s_axis_cand_tdata_i.value = word[0] if word else 0
            dut.s_axis_cand_tlast_i.value = word[1] if word else 0

    def place(self, edge, words, gaps=(), last=True):
        """Places the words from edge on, skipping gap positions, and returns their edges."""
        placed = []
        for k, word in enumerate(words):
            while edge in gaps:
                edge += 1
            self.stream[edge] = (word, int(last and k == len(words) - 1))
            placed.append(edge)
            edge += 1
        return placed

    async def until(self, edge):
        while self.edge < edge:
            await FallingEdge(self.dut.clk_i)


def expected_outputs(events):
    """Output words and records of the complete events, keyed by the edge the sink samples.

    Neutral candidates are weighted by the pass, so only their edge is checked here."""
    cand_out = {}
    neutral_edges = {}
    for event in events:
        if not event.get("complete", True):
            continue
        edges = event["edges"]
        cands = event["cands"]
        vertex = find_vertex(cands)
        header = header_word(event["bx"], event["event_number"])
        cand_out[edges[0] + LATENCY] = (header, event["bx"], 0)
        assoc = dropped = 0
        for k, cand in enumerate(cands[:USED]):
            edge = edges[1 + k] + LATENCY
            if not charged(cand):
                neutral_edges[edge] = event
            elif associated(cand, vertex):
                assoc += 1
                word = cand_word(cand) & ~(0xFF << 50) | (WEIGHT_ONE << 50)
                cand_out[edge] = (word, event["bx"], 0)
            else:
                dropped += 1
        flags = ((int(len(cands) > USED) << 2) | int(bool(event.get("crc_error"))))
        event.update(vertex=vertex, assoc=assoc, dropped=dropped, flags=flags)
        event["trailer_edge"] = edges[-1] + LATENCY
    return cand_out, neutral_edges


def check_model(bench, last_edge):
    """Every output word and record against the reference model, at its edge."""
    inputs = Inputs()
    for edge, (word, last) in sorted(bench.sent.items()):
        inputs.put(edge, word, last)
    result = simulate(inputs, last_edge)
    errors = []
    for name, words in (("cand", result.cand_words), ("vtx", result.vtx_words)):
        want = {edge: (tdata, tuser, tlast) for edge, tdata, tuser, tlast in words}
        seen = bench.seen[name]
        for edge in sorted(set(want) | set(seen)):
            if want.get(edge) != seen.get(edge):
                got, exp = seen.get(edge), want.get(edge)
                errors.append(f"{name} edge {edge}: got {got and hex(got[0])} {got and got[1:]}, "
                              f"model {exp and hex(exp[0])} {exp and exp[1:]}")
    for line in errors[:16]:
        bench.dut._log.error(line)
    assert not errors, f"{len(errors)} differences from the model"


def check(bench, events):
    errors = []
    cand_out, neutral_edges = expected_outputs(events)
    seen = dict(bench.seen["cand"])
    seen_vtx = dict(bench.seen["vtx"])

    for event in events:
        if not event.get("complete", True):
            continue
        first = event["edges"][0] + LATENCY
        last = event["trailer_edge"]
        body = {e: w for e, w in seen.items() if first <= e < last}
        neutrals = [e for e in body if e in neutral_edges]
        kept = [e for e in body if e != first]
        for edge in neutrals:
            cand_out[edge] = seen[edge]
        words = [body[e][0] for e in sorted(body)]
        crc = crc32(words) ^ (0xFFFFFFFF if event["flags"] & 0b11 else 0)
        cand_out[last] = (trailer_word(len(kept), crc), event["bx"], 1)
        record = record_word(event, event["vertex"], event["assoc"], event["dropped"],
                             len(neutrals), event["flags"])
        want = (record, event["bx"], 1)
        if seen_vtx.pop(last, None) != want:
            errors.append(f"record of event {event['event_number']} at edge {last}: "
                          f"want {record:#026x}")
    for edge in sorted(seen_vtx):
        errors.append(f"record at edge {edge} from no complete event")

    for edge in sorted(set(cand_out) | set(seen)):
        want, got = cand_out.get(edge), seen.get(edge)
        if want != got:
            errors.append(f"edge {edge}: got {got and hex(got[0])} {got and got[1:]}, "
                          f"want {want and hex(want[0])} {want and want[1:]}")
    bench.dut._log.info("%d output words and %d records seen", len(bench.seen["cand"]),
                        len(bench.seen["vtx"]))
    for line in errors[:16]:
        bench.dut._log.error(line)
    assert not errors, f"{len(errors)} differences"


def cand(pid, z0, pt, eta=0, phi=0):
    return {"pid": pid, "z0": z0, "pt": pt, "eta": eta, "phi": phi}


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def schedule(dut):
    """Complete, back-to-back, full-slot, incomplete and timed-out events through the whole top."""
    tb = TopBench(dut)
    await tb.start()
    events = []

    # A vertex at bin 38 with a charged candidate from another vertex and two neutrals
    first = {"bx": 0x123, "event_number": 0x00A001, "cands": [
        cand(0, 100, 400, 10, 20), cand(3, 0, 60, 15, 22), cand(0, 95, 300, -40, 900),
        cand(0, -300, 200, 5, 5), cand(4, 7, 30, 600, 100), cand(1, 112, 50, 700, 300)]}
    first["edges"] = tb.place(20, event_words(first))
    events.append(first)

    # Header right after the trailer, 71 candidates and the trailer at position 72
    full = {"bx": 0x456, "event_number": 0x00A002, "cands": [
        cand(k % 5, (k * 37) % 200 - 100, 5 + 13 * k, (k * 29) % 800 - 400, (k * 71) % 1024)
        for k in range(SLOT - 1)]}
    full["edges"] = tb.place(first["edges"][-1] + 1, event_words(full))
    events.append(full)

    # A header closes the next event as incomplete and opens a complete one with a CRC fault
    broken = {"bx": 0x001, "event_number": 0x00A003, "complete": False,
              "cands": [cand(0, 0, 100), cand(3, 0, 100), cand(2, 10, 10)]}
    broken["edges"] = tb.place(full["edges"][-1] + 4, event_words(broken)[:-1], last=False)
    events.append(broken)
    faulty = {"bx": 0x002, "event_number": 0x00A004, "crc_error": True,
              "cands": [cand(2, -40, 900, 100, 100), cand(3, 0, 50, 110, 100)]}
    faulty["edges"] = tb.place(broken["edges"][-1] + 1, event_words(faulty))
    events.append(faulty)

    # An event left open until the timeout, then one with idle edges and a stray word
    timed_out = {"bx": 0x003, "event_number": 0x00A005, "complete": False,
                 "cands": [cand(0, 0, 100), cand(4, 0, 100)]}
    timed_out["edges"] = tb.place(faulty["edges"][-1] + 3, event_words(timed_out)[:-1],
                                  last=False)
    events.append(timed_out)
    gappy = {"bx": 0x004, "event_number": 0x00A006,
             "cands": [cand(0, 300, 64, 0, 0), cand(1, 310, 64, 0, 0), cand(4, 300, 20, 3, 3)]}
    start = timed_out["edges"][0] + SLOT + 10
    stray = (0b01 << 62) | (1 << 60)
    words = event_words(gappy)
    words[-1] = trailer_word(3, crc32(words[:2] + [stray] + words[2:-1]))
    gappy["edges"] = tb.place(start, words, gaps={start + 2, start + 3, start + 5})
    tb.stream[start + 3] = (stray, 0)
    events.append(gappy)

    # No charged candidate, so no vertex
    quiet = {"bx": 0x005, "event_number": 0x00A007, "cands": [cand(3, 0, 40), cand(4, 0, 1)]}
    quiet["edges"] = tb.place(gappy["edges"][-1] + 2, event_words(quiet))
    events.append(quiet)

    last_edge = quiet["edges"][-1] + LATENCY + 10
    await tb.until(last_edge)
    check(tb, events)
    check_model(tb, last_edge)
