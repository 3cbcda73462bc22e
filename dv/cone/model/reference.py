import zlib
from dataclasses import dataclass, field, replace

from .words import (MASK64, PID_CHARGED_HADRON, PID_ELECTRON, PID_MUON, PID_NEUTRAL_HADRON,
                    PID_PHOTON, classify, crc32_words, decode_candidate, decode_header,
                    decode_trailer, jet_word, tau_end_word, tau_word, trailer_word)

__all__ = ["Inputs", "Registers", "Result", "simulate", "search", "sorted_cells"]

# TIMING AND SIZES
CELLS = 64
OVER_LENGTH_AT = 65
TIMEOUT_AGE = 72
SORTER_DELAY = 2                      # word or timeout at t reaches the sorter at t + 2
COUNTER_DELAY = 3                     # a framer fault at t lands at t + 3
SEARCH_OCCUPANCY = 66
START_LIMIT = 74
QUEUE_ENTRIES = 4
RECORD_LATENCY = 150
COUNTER_MAX = 0xFFFFFFFF
PT_MAX = 0xFFFF
TAU_COUNT_MAX = 15
DR2_MAX = 131071
AXIS_MAX = 256

# COUNTERS
STRAY, MISSING_TRAILER, OVER_LENGTH, LENGTH, CRC, OVERRUN = range(6)
NUM_COUNTERS = 6
COUNTER_NAMES = ("stray", "missing_trailer", "over_length", "length", "crc", "overrun")

# REGISTER MAP
ID_VALUE = 0x434F4E45
VERSION_VALUE = 0x00010000
LATENCY_VALUE = (SEARCH_OCCUPANCY << 16) | (RECORD_LATENCY << 8) | RECORD_LATENCY

ADDR_ID = 0x000
ADDR_VERSION = 0x004
ADDR_LATENCY = 0x008
ADDR_COUNTER_CLEAR = 0x00C
ADDR_COUNTER = 0x040

READ_ONLY = {ADDR_ID: ID_VALUE, ADDR_VERSION: VERSION_VALUE, ADDR_LATENCY: LATENCY_VALUE}
FIELDS = {                            # address: (name, mask)
    0x010: ("jet_radius2", 0xFFFF),
    0x014: ("jet_seed_pt", 0xFFFF),
    0x018: ("jet_limit", 0x1F),
    0x01C: ("jet_area", 0xFF),
    0x020: ("tau_seed_pt", 0xFFFF),
    0x024: ("tau_signal_radius2", 0xFFFF),
    0x028: ("tau_isolation_radius2", 0xFFFF),
    0x02C: ("tau_limit", 0xF),
}
ADDRESS = {name: address for address, (name, _) in FIELDS.items()}
LIMIT_RANGE = {"jet_limit": (1, 16), "tau_limit": (1, 8)}

CHARGED_PIDS = (PID_CHARGED_HADRON, PID_ELECTRON, PID_MUON)
NEUTRAL_PIDS = (PID_PHOTON, PID_NEUTRAL_HADRON)
TAU_SEED_PIDS = (PID_CHARGED_HADRON, PID_ELECTRON)


@dataclass
class Registers:
    jet_radius2: int = 10486
    jet_seed_pt: int = 8
    jet_limit: int = 16
    jet_area: int = 32
    tau_seed_pt: int = 8
    tau_signal_radius2: int = 656
    tau_isolation_radius2: int = 10486
    tau_limit: int = 8

    def copy(self):
        return replace(self)

    def writes(self):
        """(address, value) of every register that differs from its reset value."""
        default = Registers()
        return [(ADDRESS[name], getattr(self, name)) for name in ADDRESS
                if getattr(self, name) != getattr(default, name)]


@dataclass
class Inputs:
    transfers: list = field(default_factory=list)     # (edge, tdata, tlast)
    apb: list = field(default_factory=list)           # (edge, write, addr, wdata, strb)
    resets: list = field(default_factory=list)        # (first_low_edge, first_high_edge)


@dataclass
class Result:
    jet_words: list = field(default_factory=list)     # (edge, tdata, tuser, tlast)
    tau_words: list = field(default_factory=list)
    apb: list = field(default_factory=list)           # (edge, prdata, pslverr)
    counters: list = field(default_factory=lambda: [0] * NUM_COUNTERS)
    events: list = field(default_factory=list)
    counter_updates: list = field(default_factory=list)   # (landing edge, k), resets applied
    queue_peak: int = 0
    last_edge: int = None


@dataclass(frozen=True)
class Candidate:
    pt: int
    eta: int
    phi: int
    pid: int
    edge: int                         # transfer edge, for tracing only

    def as_dict(self):
        return {"pt": self.pt, "eta": self.eta, "phi": self.phi, "pid": self.pid, "edge": self.edge}


# DISTANCE

def phi_difference(phi, phi_seed):
    dphi = (phi - phi_seed) % 1024
    return dphi - 1024 if dphi >= 512 else dphi


def distance2(eta, phi, eta_seed, phi_seed):
    a = min(abs(eta - eta_seed), AXIS_MAX)
    m = abs(phi_difference(phi, phi_seed))
    b = min((25 * m + 8) >> 4, AXIS_MAX)
    return min(a * a + b * b, DR2_MAX)


def inside(cell, seed, radius2):
    return distance2(cell.eta, cell.phi, seed.eta, seed.phi) < radius2


# SORTER

def sorter_insert(cells, candidate):
    """Inserts in key order behind equal keys; returns False when a full sorter drops it."""
    position = len(cells)
    while position > 0 and cells[position - 1].pt < candidate.pt:
        position -= 1
    if position == CELLS:
        return False
    cells.insert(position, candidate)
    if len(cells) > CELLS:
        cells.pop()
    return True


# SEARCH

def find_jets(cells, registers):
    """Jets in seed order, each with the indices of its members in the cells."""
    clustered = [False] * len(cells)
    jets = []
    while len(jets) < registers.jet_limit:
        seed = next((n for n, cell in enumerate(cells)
                     if not clustered[n] and cell.pt >= registers.jet_seed_pt), None)
        if seed is None:
            break
        available = [n for n in range(len(cells)) if not clustered[n]]
        members = [n for n in available
                   if n == seed or inside(cells[n], cells[seed], registers.jet_radius2)]
        for n in members:
            clustered[n] = True
        total = sum(cells[n].pt for n in members)
        jets.append({
            "seed": seed, "available": available, "members": members, "sum": total,
            "pt": min(total, PT_MAX), "saturated": int(total >= PT_MAX), "count": len(members),
            "eta": cells[seed].eta, "phi": cells[seed].phi,
        })
    return jets


def find_taus(cells, registers):
    """Taus in seed order, each with the indices of its signal and isolation members."""
    in_tau = [False] * len(cells)
    taus = []
    while len(taus) < registers.tau_limit:
        seed = next((n for n, cell in enumerate(cells)
                     if not in_tau[n] and cell.pid in TAU_SEED_PIDS
                     and cell.pt >= registers.tau_seed_pt), None)
        if seed is None:
            break
        available = [n for n in range(len(cells)) if not in_tau[n]]
        signal = [n for n in available
                  if n == seed or inside(cells[n], cells[seed], registers.tau_signal_radius2)]
        isolation = [n for n in range(len(cells)) if n not in signal
                     and inside(cells[n], cells[seed], registers.tau_isolation_radius2)]
        for n in signal:
            in_tau[n] = True
        signal_sum = sum(cells[n].pt for n in signal)
        isolation_sum = sum(cells[n].pt for n in isolation)
        taus.append({
            "seed": seed, "available": available, "signal": signal, "isolation": isolation,
            "sum": signal_sum, "isolation_sum": isolation_sum,
            "pt": min(signal_sum, PT_MAX), "isolation_pt": min(isolation_sum, PT_MAX),
            "saturated": int(signal_sum >= PT_MAX or isolation_sum >= PT_MAX),
            "charged": min(sum(1 for n in signal if cells[n].pid in CHARGED_PIDS), TAU_COUNT_MAX),
            "neutral": min(sum(1 for n in signal if cells[n].pid in NEUTRAL_PIDS), TAU_COUNT_MAX),
            "eta": cells[seed].eta, "phi": cells[seed].phi,
        })
    return taus


def search(cells, registers):
    return find_jets(cells, registers), find_taus(cells, registers)


def sorted_cells(candidates):
    """The sorter's cells after the candidates arrive in order, as Candidates."""
    cells = []
    for n, candidate in enumerate(candidates):
        if not isinstance(candidate, Candidate):
            fields = candidate if isinstance(candidate, dict) else dict(
                zip(("pt", "eta", "phi", "pid"), candidate))
            candidate = Candidate(fields["pt"], fields["eta"], fields["phi"],
                                  fields.get("pid", PID_CHARGED_HADRON), n)
        sorter_insert(cells, candidate)
    return cells


# RECORDS

def record_words(event):
    """Jet and tau record words of a searched or overrun event, before any reset cuts them."""
    start = event["t_h"] + RECORD_LATENCY
    bx = event["bx"]
    area = event["registers"].jet_area if event["registers"] else 0
    jets = [jet_word(j["pt"], j["eta"], j["phi"], j["count"], area, j["saturated"])
            for j in event["jets"]]
    header = event["header"]
    jet_data = [header] + jets + [trailer_word(len(jets), crc32_words([header] + jets))]
    taus = [tau_word(t["pt"], t["eta"], t["phi"], t["isolation_pt"], t["charged"], t["neutral"],
                     t["saturated"]) for t in event["taus"]]
    flags = event["flags"]
    end = tau_end_word(bx, event["event_number"], event["received"], len(jets), len(taus),
                       overrun=flags["overrun"], crc=flags["crc"], length=flags["length"],
                       over_length=flags["over_length"])
    tau_data = taus + [end]
    jet_record = [(start + n, word, bx, int(n == len(jet_data) - 1)) for n, word in enumerate(jet_data)]
    tau_record = [(start + n, word, bx, int(n == len(tau_data) - 1)) for n, word in enumerate(tau_data)]
    return jet_record, tau_record


# REGISTER ACCESS

def read_register(registers, counters, address):
    """(prdata, pslverr) of a read with the state just before its edge."""
    if address & 3:
        return 0, 1
    if address in READ_ONLY:
        return READ_ONLY[address], 0
    if address == ADDR_COUNTER_CLEAR:
        return 0, 0
    if address in FIELDS:
        return getattr(registers, FIELDS[address][0]), 0
    if ADDR_COUNTER <= address < ADDR_COUNTER + 4 * NUM_COUNTERS:
        return counters[(address - ADDR_COUNTER) >> 2], 0
    return 0, 1


def write_error(address, wdata, strb):
    """True when a write ends with PSLVERR and has no effect."""
    if address & 3 or strb != 0xF:
        return True
    if address == ADDR_COUNTER_CLEAR:
        return False
    if address not in FIELDS:
        return True
    name = FIELDS[address][0]
    if name in LIMIT_RANGE:
        low, high = LIMIT_RANGE[name]
        return not low <= wdata <= high
    return False


# EDGE-LEVEL MODEL

class _Finder:
    def __init__(self, inputs):
        self.transfers = {}
        for edge, tdata, tlast in inputs.transfers:
            if edge in self.transfers:
                raise ValueError(f"two transfers at edge {edge}")
            self.transfers[edge] = (int(tdata) & MASK64, int(tlast))
        self.accesses = {}
        for access in inputs.apb:
            if access[0] in self.accesses:
                raise ValueError(f"two APB accesses at edge {access[0]}")
            self.accesses[access[0]] = access
        self.reset_edges = set()
        for first_low, first_high in inputs.resets:
            self.reset_edges.update(range(first_low, first_high))
        self.apb_order = [access[0] for access in inputs.apb]
        self.result = Result()
        self.apb_responses = {}
        self._clear()

    def _clear(self):
        self.registers = Registers()
        self.counters = [0] * NUM_COUNTERS
        self.pending_counts = {}      # landing edge: [k, ...]
        self.pending_sorter = {}      # edge: ("candidate", Candidate) or ("close", event)
        self.open_event = None
        self.cells = []
        self.held = None
        self.blocked = False
        self.last_handoff = None
        self.queue = []               # events holding an entry, in close order
        self.planned_jet_words = []
        self.planned_tau_words = []

    # RUN
    def run(self, last_edge):
        first_edge = min([0, *self.transfers, *self.accesses, *self.reset_edges])
        for edge in range(first_edge, last_edge + 1):
            if edge in self.reset_edges:
                self._reset(edge)
                continue
            response = self._apb_read(edge)
            self._sorter(edge)
            self._count(edge, response)
            self._apb_write(edge, response)
            self._framer(edge)

        # Outputs planned past the last edge are left out, as are words cut by a reset
        result = self.result
        result.jet_words.extend(w for w in self.planned_jet_words if w[0] <= last_edge)
        result.tau_words.extend(w for w in self.planned_tau_words if w[0] <= last_edge)
        result.jet_words.sort()
        result.tau_words.sort()
        result.counters = list(self.counters)
        result.apb = [self.apb_responses[edge] for edge in self.apb_order]
        result.last_edge = last_edge
        return result

    def _reset(self, edge):
        for event in self.result.events:
            if event["fate"] is None:
                event["fate"] = "reset"
            if event["cut_by_reset"] is None and event["jet_words"] and event["jet_words"][-1][0] >= edge:
                event["cut_by_reset"] = edge
        if self.open_event is not None and self.open_event["close_reason"] is None:
            self.open_event["close_reason"] = "reset"
        if edge in self.accesses:
            self.apb_responses[edge] = (edge + 1, None, None)
        self.result.jet_words.extend(w for w in self.planned_jet_words if w[0] < edge)
        self.result.tau_words.extend(w for w in self.planned_tau_words if w[0] < edge)
        self._clear()

    # APB
    def _apb_read(self, edge):
        access = self.accesses.get(edge)
        if access is None:
            return None
        _, write, address, wdata, strb = access
        address &= 0xFFF
        # An access whose setup phase was sampled in reset, or whose completion falls in reset,
        # is never answered.
        if edge - 1 in self.reset_edges or edge + 1 in self.reset_edges:
            self.apb_responses[edge] = (edge + 1, None, None)
            return None
        if write:
            error = write_error(address, int(wdata), int(strb))
            response = (edge + 1, 0, int(error))
        else:
            prdata, error = read_register(self.registers, self.counters, address)
            response = (edge + 1, prdata if not error else 0, error)
        self.apb_responses[edge] = response
        return access if write and not response[2] else None

    def _apb_write(self, edge, access):
        if access is None:
            return
        _, _, address, wdata, _ = access
        address &= 0xFFF
        if address in FIELDS:
            name, mask = FIELDS[address]
            setattr(self.registers, name, int(wdata) & mask)

    # COUNTERS
    def _schedule_count(self, landing, k):
        self.pending_counts.setdefault(landing, []).append(k)

    def _count(self, edge, write_access):
        clear = 0
        if write_access is not None and write_access[2] & 0xFFF == ADDR_COUNTER_CLEAR:
            clear = int(write_access[3])
        increments = [0] * NUM_COUNTERS
        for k in self.pending_counts.pop(edge, ()):
            increments[k] += 1
            self.result.counter_updates.append((edge, k))
        for k in range(NUM_COUNTERS):
            base = 0 if clear >> k & 1 else self.counters[k]
            self.counters[k] = min(base + increments[k], COUNTER_MAX)

    # FRAMER
    def _new_event(self, edge, word):
        header = decode_header(word)
        event = {
            "t_h": edge, "header": word, **header,
            "close_edge": None, "close_reason": None, "sorter_close_edge": None, "complete": False,
            "received": 0, "crc": zlib.crc32(word.to_bytes(8, "little")),
            "trailer": None,
            "flags": {"over_length": 0, "length": 0, "crc": 0, "overrun": 0},
            "fate": None, "overrun_reason": None, "handoff_edge": None, "handoff_age": None,
            "registers": None, "cells": [], "jets": [], "taus": [],
            "queue_depth": None, "release_edge": None,
            "jet_words": [], "tau_words": [], "cut_by_reset": None,
        }
        self.result.events.append(event)
        self.open_event = event

    def _close(self, edge, reason, complete):
        event = self.open_event
        self.open_event = None
        event["close_edge"] = edge
        event["close_reason"] = reason
        event["complete"] = complete
        event["sorter_close_edge"] = edge + SORTER_DELAY
        if not complete:
            event["fate"] = "incomplete"
            self._schedule_count(edge + COUNTER_DELAY, MISSING_TRAILER)
        self.pending_sorter[edge + SORTER_DELAY] = ("close", event)

    def _framer(self, edge):
        transfer = self.transfers.get(edge)
        word, last = transfer if transfer is not None else (None, None)
        kind = classify(word, last) if transfer is not None else None
        event = self.open_event

        # Timeout at age 72, unless a trailer or header is sampled at that edge
        if event is not None and edge - event["t_h"] >= TIMEOUT_AGE and kind not in ("header", "trailer"):
            self._close(edge, "timeout", complete=False)
            event = None

        if transfer is None:
            return
        if event is None:
            if kind == "header":
                self._new_event(edge, word)
            else:
                self._schedule_count(edge + COUNTER_DELAY, STRAY)
            return

        if kind == "candidate":
            event["crc"] = zlib.crc32(word.to_bytes(8, "little"), event["crc"])
            event["received"] += 1
            if event["received"] == OVER_LENGTH_AT:
                event["flags"]["over_length"] = 1
                self._schedule_count(edge + COUNTER_DELAY, OVER_LENGTH)
            fields = decode_candidate(word)
            candidate = Candidate(fields["pt"], fields["eta"], fields["phi"], fields["pid"], edge)
            self.pending_sorter[edge + SORTER_DELAY] = ("candidate", candidate)
        elif kind == "trailer":
            trailer = decode_trailer(word)
            event["trailer"] = trailer
            if trailer["count"] != event["received"]:
                event["flags"]["length"] = 1
                self._schedule_count(edge + COUNTER_DELAY, LENGTH)
            if trailer["crc"] != event["crc"]:
                event["flags"]["crc"] = 1
                self._schedule_count(edge + COUNTER_DELAY, CRC)
            self._close(edge, "trailer", complete=True)
        elif kind == "header":
            self._close(edge, "header", complete=False)
            self._new_event(edge, word)
        else:
            event["crc"] = zlib.crc32(word.to_bytes(8, "little"), event["crc"])
            self._schedule_count(edge + COUNTER_DELAY, STRAY)

    # SORTER
    def _search_free(self, edge):
        return self.last_handoff is None or edge - self.last_handoff >= SEARCH_OCCUPANCY

    def _entries_taken(self, edge):
        return sum(1 for event in self.queue
                   if event["release_edge"] is None or event["release_edge"] > edge)

    def _sorter(self, edge):
        item = self.pending_sorter.pop(edge, None)
        handed_off = False

        # Step 1: hand-off or start-limit overrun of a held event
        if self.held is not None and self._search_free(edge):
            event = self.held
            self.held = None
            if edge - event["t_h"] > START_LIMIT:
                self.cells = []
                self._overrun(event, "start limit", edge + 1)
            else:
                self._hand_off(event, edge)
                handed_off = True

        if item is None:
            return
        kind, payload = item

        # Step 2: candidates
        if kind == "candidate":
            if self.held is not None:
                self.blocked = True
            elif not self.blocked:
                sorter_insert(self.cells, payload)
            return

        event = payload
        blocked = self.blocked
        self.blocked = False

        # Step 3: incomplete close
        if not event["complete"]:
            if self.held is None:
                self.cells = []
            return

        # Step 4: complete close
        if self._entries_taken(edge) >= QUEUE_ENTRIES:
            event["fate"] = "dropped"
            event["overrun_reason"] = "queue full"
            self._schedule_count(edge + 1, OVERRUN)
            if self.held is None:
                self.cells = []
            return
        self.queue.append(event)
        event["queue_depth"] = self._entries_taken(edge)
        self.result.queue_peak = max(self.result.queue_peak, event["queue_depth"])
        if blocked:
            self._overrun(event, "blocked", edge + 1)
        elif self.held is not None:
            self._overrun(event, "sorter busy", edge + 1)
        elif self._search_free(edge) and not handed_off:
            self._hand_off(event, edge)
        else:
            self.held = event

    def _overrun(self, event, reason, count_edge):
        event["fate"] = "overrun"
        event["overrun_reason"] = reason
        event["flags"]["overrun"] = 1
        self._schedule_count(count_edge, OVERRUN)
        self._plan_records(event)

    def _hand_off(self, event, edge):
        event["fate"] = "searched"
        event["handoff_edge"] = edge
        event["handoff_age"] = edge - event["t_h"]
        event["registers"] = self.registers.copy()
        cells = self.cells
        self.cells = []
        self.last_handoff = edge
        event["cells"] = [cell.as_dict() for cell in cells]
        event["jets"], event["taus"] = search(cells, event["registers"])
        self._plan_records(event)

    def _plan_records(self, event):
        jet_record, tau_record = record_words(event)
        event["jet_words"] = jet_record
        event["tau_words"] = tau_record
        event["release_edge"] = max(jet_record[-1][0], tau_record[-1][0])
        self.planned_jet_words.extend(jet_record)
        self.planned_tau_words.extend(tau_record)


def simulate(inputs, last_edge):
    """Every output and APB response of the finder from its implied reset up to last_edge.

    result.apb has one (edge, prdata, pslverr) per access, at the edge at which PREADY is sampled
    high (the access edge + 1), or with None for an access that reset leaves unanswered.
    result.counters are the counters after last_edge, as a read at last_edge + 1 returns them."""
    return _Finder(inputs).run(last_edge)
