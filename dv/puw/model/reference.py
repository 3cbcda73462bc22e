import bisect
import zlib
from dataclasses import dataclass, field

from .arithmetic import (Lane, NO_VERTEX, Registers, associated, histogram, vertex_search,
                         weigh_neutral)
from .words import (MASK64, classify, decode_candidate, decode_header, decode_trailer, is_charged,
                    output_trailer, vertex_record, with_pt, with_weight)

__all__ = ["Inputs", "Result", "Event", "simulate", "decide", "read_register", "write_error",
           "FIELDS", "ADDRESS", "COUNTER_NAMES"]

# SCHEDULE
LATENCY = 112                         # L
DECISION = 84                         # P0
TIMEOUT_AGE = 72
COUNTER_DELAY = 3
USED_MAX = 64
CHARGED_WEIGHT = 128
COUNTER_MAX = 0xFFFFFFFF

# COUNTERS
STRAY, MISSING_TRAILER, OVER_LENGTH, LENGTH, CRC = range(5)
NUM_COUNTERS = 5
COUNTER_NAMES = ("stray", "missing_trailer", "over_length", "length", "crc")

# REGISTER MAP
ID_VALUE = 0x50555720
VERSION_VALUE = 0x00010000
LATENCY_VALUE = (DECISION << 8) | LATENCY

ADDR_ID = 0x000
ADDR_VERSION = 0x004
ADDR_LATENCY = 0x008
ADDR_COUNTER_CLEAR = 0x00C
ADDR_COUNTER = 0x080

READ_ONLY = {ADDR_ID: ID_VALUE, ADDR_VERSION: VERSION_VALUE, ADDR_LATENCY: LATENCY_VALUE}
FIELDS = {                            # address: (name, mask)
    0x010: ("vertex_window", 0x3FF),
    0x014: ("rmin2", 0xFFFF),
    0x018: ("r02", 0xFFFF),
    0x01C: ("region_edge", 0x7FF),
    0x020: ("central_a0", 0x7FF),
    0x024: ("central_a", 0xFFFF),
    0x028: ("central_p0", 0xFFFF),
    0x02C: ("central_b", 0xFFFF),
    0x030: ("central_cut", 0xFFFF),
    0x040: ("forward_a0", 0x7FF),
    0x044: ("forward_a", 0xFFFF),
    0x048: ("forward_p0", 0xFFFF),
    0x04C: ("forward_b", 0xFFFF),
    0x050: ("forward_cut", 0xFFFF),
}
ADDRESS = {name: address for address, (name, _) in FIELDS.items()}


def counter_address(k):
    return ADDR_COUNTER + 4 * k


def read_register(registers, counters, address):
    """(prdata, pslverr) of a read with the state just before its edge."""
    address &= 0xFFF
    if address & 3:
        return 0, 1
    if address in READ_ONLY:
        return READ_ONLY[address], 0
    if address == ADDR_COUNTER_CLEAR:
        return 0, 0
    if address in FIELDS:
        return getattr(registers, FIELDS[address][0]), 0
    if ADDR_COUNTER <= address < counter_address(NUM_COUNTERS):
        return counters[(address - ADDR_COUNTER) >> 2], 0
    return 0, 1


def write_error(address, strb=0xF):
    """True when a write ends with PSLVERR and has no effect."""
    address &= 0xFFF
    if address & 3 or strb != 0xF:
        return True
    return address != ADDR_COUNTER_CLEAR and address not in FIELDS


# STIMULUS AND RESULTS

@dataclass
class Inputs:
    transfers: list = field(default_factory=list)     # (edge, tdata, tlast)
    apb: list = field(default_factory=list)           # (edge, write, address, wdata, strb)
    resets: list = field(default_factory=list)        # (first low edge, first high edge)

    @classmethod
    def from_cycles(cls, cycles, first_edge=0):
        """Transfers from one (valid, tdata, tlast) per edge, starting at first_edge."""
        inputs = cls()
        for offset, (valid, tdata, tlast) in enumerate(cycles):
            if valid:
                inputs.transfers.append((first_edge + offset, tdata, tlast))
        return inputs

    def put(self, edge, tdata, tlast=0):
        self.transfers.append((edge, tdata, tlast))

    def write(self, edge, address, value, strb=0xF):
        """A write taking effect at edge, to an address or a register name."""
        address = ADDRESS.get(address, address)
        self.apb.append((edge, 1, address, value, strb))

    def clear(self, edge, mask):
        self.write(edge, ADDR_COUNTER_CLEAR, mask)

    def read(self, edge, address):
        address = ADDRESS.get(address, address)
        self.apb.append((edge, 0, address, 0, 0))

    def reset(self, first_low, first_high):
        self.resets.append((first_low, first_high))


@dataclass
class Event:
    t_h: int
    header: int
    bx: int
    event_number: int
    crc: int                          # running CRC-32 of the input event
    close_edge: int = None
    close_reason: str = None          # trailer, header, timeout or reset
    complete: bool = False
    received: int = 0
    used: list = field(default_factory=list)          # (edge, word) of the used candidates
    trailer: dict = None
    over_length: bool = False
    length: bool = False
    crc_fault: bool = False
    fate: str = None                  # output, incomplete or reset
    registers: Registers = None
    vertex: object = None
    candidates: list = field(default_factory=list)    # per used candidate, in input order
    neutrals: list = field(default_factory=list)      # per used neutral, with its intermediates
    cand_words: list = field(default_factory=list)    # (edge, tdata, tuser, tlast) planned
    record: dict = None
    vtx_words: list = field(default_factory=list)

    @property
    def decision_edge(self):
        return self.t_h + DECISION


@dataclass
class Result:
    cand_words: list = field(default_factory=list)    # (edge, tdata, tuser, tlast)
    vtx_words: list = field(default_factory=list)     # (edge, tdata, tuser, tlast)
    apb: list = field(default_factory=list)           # (edge, prdata, pslverr) per access
    events: list = field(default_factory=list)
    counter_updates: list = field(default_factory=list)   # (landing edge, k)
    counter_history: list = field(default_factory=list)   # (edge, counters after it)
    register_history: list = field(default_factory=list)  # (edge, Registers after it)
    counters: list = field(default_factory=lambda: [0] * NUM_COUNTERS)
    last_edge: int = None

    def _at(self, history, edge, default):
        position = bisect.bisect_right(history, edge, key=lambda entry: entry[0])
        return history[position - 1][1] if position else default

    def counters_at(self, edge):
        """Counters just after edge, as a read at edge + 1 returns them."""
        return list(self._at(self.counter_history, edge, (0,) * NUM_COUNTERS))

    def registers_at(self, edge):
        return self._at(self.register_history, edge, Registers()).copy()

    def complete_events(self):
        return [event for event in self.events if event.complete and event.fate == "output"]


# DECISION

def decide(event, registers):
    """Fills in the vertex, association, weights, output words and record of a complete event.

    registers is the copy taken at the decision edge."""
    event.registers = registers.copy()

    # Vertex
    used = [(edge, word, decode_candidate(word)) for edge, word in event.used]
    bins = histogram((fields["z0"], fields["pt"]) for _, word, fields in used if is_charged(word))
    event.vertex = vertex_search(bins)

    # Association
    lanes = []
    for _, word, fields in used:
        charged = is_charged(word)
        is_associated = charged and associated(fields["z0"], event.vertex, registers.vertex_window)
        lanes.append(Lane(fields["eta"], fields["phi"], fields["pt"], charged, is_associated))

    # Weighting
    kept_words = []
    counts = {"associated": 0, "dropped": 0, "kept_neutral": 0}
    event.candidates, event.neutrals = [], []
    for index, ((edge, word, fields), lane) in enumerate(zip(used, lanes)):
        entry = {"edge": edge, "position": edge - event.t_h, "word": word, **fields,
                 "charged": lane.charged, "associated": lane.associated}
        if lane.charged:
            kept = lane.associated
            out = with_weight(word, CHARGED_WEIGHT) if kept else None
            counts["associated" if kept else "dropped"] += 1
        else:
            weight = weigh_neutral(lanes, index, registers)
            kept = weight.kept
            out = with_weight(with_pt(word, weight.out_pt), weight.w) if kept else None
            counts["kept_neutral"] += int(kept)
            entry["weight"] = weight
            event.neutrals.append({"index": index, "edge": edge, "eta": fields["eta"],
                                   "phi": fields["phi"], "pt": fields["pt"], "pid": fields["pid"],
                                   "weight": weight})
        entry["kept"] = kept
        entry["out"] = out
        event.candidates.append(entry)
        if kept:
            kept_words.append((edge, out))

    # Output event
    bx = event.bx
    inverted = event.length or event.crc_fault
    trailer = output_trailer(event.header, [word for _, word in kept_words], inverted)
    event.cand_words = ([(event.t_h + LATENCY, event.header, bx, 0)]
                        + [(edge + LATENCY, word, bx, 0) for edge, word in kept_words]
                        + [(event.close_edge + LATENCY, trailer, bx, 1)])

    # Vertex record
    vertex = event.vertex
    event.record = {
        "bx": bx, "event_number": event.event_number, "vertex_z": vertex.z,
        "vertex_bin": vertex.bin, "window_sum": vertex.window_sum, **counts,
        "no_vertex": int(not vertex.found), "over_length": int(event.over_length),
        "length": int(event.length), "crc": int(event.crc_fault),
    }
    event.vtx_words = [(event.close_edge + LATENCY, vertex_record(**event.record), bx, 1)]
    return event


# EDGE-LEVEL MODEL

class _Unit:
    def __init__(self, inputs):
        self.transfers = {}
        for edge, tdata, tlast in inputs.transfers:
            if edge in self.transfers:
                raise ValueError(f"two transfers at edge {edge}")
            self.transfers[edge] = (int(tdata) & MASK64, int(tlast) & 1)
        self.accesses = {}
        for access in inputs.apb:
            if access[0] in self.accesses:
                raise ValueError(f"two APB accesses at edge {access[0]}")
            self.accesses[access[0]] = access
        self.access_order = [access[0] for access in inputs.apb]
        self.reset_edges = set()
        for first_low, first_high in inputs.resets:
            self.reset_edges.update(range(first_low, first_high))
        self.result = Result()
        self.responses = {}
        self._reset_state()

    def _reset_state(self):
        self.registers = Registers()
        self.counters = [0] * NUM_COUNTERS
        self.pending_counts = {}      # landing edge: [k, ...]
        self.open_event = None
        self.waiting = {}             # decision edge: complete event
        self.planned_cand = []
        self.planned_vtx = []

    def run(self, last_edge):
        first_edge = min([0, *self.transfers, *self.accesses, *self.reset_edges])
        self.result.counter_history.append((first_edge - 1, (0,) * NUM_COUNTERS))
        self.result.register_history.append((first_edge - 1, Registers()))
        for edge in range(first_edge, last_edge + 1):
            if edge in self.reset_edges:
                self._reset(edge)
                continue
            access = self._apb_access(edge)
            self._decide(edge)
            self._count(edge, access)
            self._write(edge, access)
            self._frame(edge)

        # Words planned past the last edge are left out
        result = self.result
        result.cand_words += [w for w in self.planned_cand if w[0] <= last_edge]
        result.vtx_words += [w for w in self.planned_vtx if w[0] <= last_edge]
        result.cand_words.sort(key=lambda w: w[0])
        result.vtx_words.sort(key=lambda w: w[0])
        result.counters = list(self.counters)
        result.apb = [self.responses[edge] for edge in self.access_order if edge in self.responses]
        result.last_edge = last_edge
        return result

    def _reset(self, edge):
        # Words already out stay out, the rest of every output event is lost
        self.result.cand_words += [w for w in self.planned_cand if w[0] < edge]
        self.result.vtx_words += [w for w in self.planned_vtx if w[0] < edge]
        for event in self.result.events:
            if event.fate is None or (event.fate == "output"
                                      and event.cand_words and event.cand_words[-1][0] >= edge):
                event.fate = "reset"
        if self.open_event is not None:
            self.open_event.close_reason = "reset"
        if edge in self.accesses:
            self.responses[edge] = (edge + 1, None, None)
        changed = self.counters != [0] * NUM_COUNTERS or self.registers != Registers()
        self._reset_state()
        if changed:
            self.result.counter_history.append((edge, (0,) * NUM_COUNTERS))
            self.result.register_history.append((edge, Registers()))

    # APB
    def _apb_access(self, edge):
        """Answers the access at edge and returns it when it is a write that takes effect."""
        access = self.accesses.get(edge)
        if access is None:
            return None
        _, write, address, wdata, strb = access
        # A setup phase sampled in reset, or a completion that falls in reset, is never answered
        if edge - 1 in self.reset_edges or edge + 1 in self.reset_edges:
            self.responses[edge] = (edge + 1, None, None)
            return None
        if write:
            error = write_error(address, strb)
            self.responses[edge] = (edge + 1, 0, int(error))
            return None if error else access
        prdata, error = read_register(self.registers, self.counters, address)
        self.responses[edge] = (edge + 1, 0 if error else prdata, error)
        return None

    def _write(self, edge, access):
        if access is None:
            return
        address = access[2] & 0xFFF
        if address in FIELDS:
            name, mask = FIELDS[address]
            setattr(self.registers, name, int(access[3]) & mask)
            self.result.register_history.append((edge, self.registers.copy()))

    # COUNTERS
    def _schedule_count(self, edge, k):
        self.pending_counts.setdefault(edge + COUNTER_DELAY, []).append(k)

    def _count(self, edge, access):
        clear = 0
        if access is not None and access[2] & 0xFFF == ADDR_COUNTER_CLEAR:
            clear = int(access[3])
        increments = [0] * NUM_COUNTERS
        for k in self.pending_counts.pop(edge, ()):
            increments[k] += 1
            self.result.counter_updates.append((edge, k))
        before = list(self.counters)
        for k in range(NUM_COUNTERS):
            base = 0 if clear >> k & 1 else self.counters[k]
            self.counters[k] = min(base + increments[k], COUNTER_MAX)
        if self.counters != before:
            self.result.counter_history.append((edge, tuple(self.counters)))

    # DECISION
    def _decide(self, edge):
        event = self.waiting.pop(edge, None)
        if event is None:
            return
        decide(event, self.registers)
        event.fate = "output"
        self.planned_cand += event.cand_words
        self.planned_vtx += event.vtx_words

    # FRAMER
    def _open(self, edge, word):
        header = decode_header(word)
        event = Event(edge, word, header["bx"], header["event_number"],
                      zlib.crc32(word.to_bytes(8, "little")))
        self.result.events.append(event)
        self.open_event = event

    def _close(self, edge, reason):
        event = self.open_event
        self.open_event = None
        event.close_edge = edge
        event.close_reason = reason
        event.complete = reason == "trailer"
        if event.complete:
            self.waiting[event.decision_edge] = event
        else:
            event.fate = "incomplete"
            self._schedule_count(edge, MISSING_TRAILER)

    def _frame(self, edge):
        transfer = self.transfers.get(edge)
        word, last = transfer if transfer is not None else (None, None)
        kind = classify(word, last) if transfer is not None else None
        event = self.open_event

        # Timeout at age 72, unless a well-formed trailer or header is sampled at that edge
        if event is not None and edge - event.t_h >= TIMEOUT_AGE and kind not in ("trailer", "header"):
            self._close(edge, "timeout")
            event = None

        if transfer is None:
            return
        if event is None:
            if kind == "header":
                self._open(edge, word)
            else:
                self._schedule_count(edge, STRAY)
            return

        if kind == "header":
            self._close(edge, "header")
            self._open(edge, word)
            return

        if kind == "trailer":
            trailer = decode_trailer(word)
            event.trailer = trailer
            event.length = trailer["count"] != event.received
            event.crc_fault = trailer["crc"] != event.crc
            if event.length:
                self._schedule_count(edge, LENGTH)
            if event.crc_fault:
                self._schedule_count(edge, CRC)
            self._close(edge, "trailer")
            return

        # Candidates and malformed words are both in the CRC
        event.crc = zlib.crc32(word.to_bytes(8, "little"), event.crc)
        if kind == "candidate":
            event.received += 1
            if event.received <= USED_MAX:
                event.used.append((edge, word))
            elif event.received == USED_MAX + 1:
                event.over_length = True
                self._schedule_count(edge, OVER_LENGTH)
        else:
            self._schedule_count(edge, STRAY)


def simulate(inputs, last_edge):
    """Every output word, APB response and counter value from the implied reset up to last_edge.

    result.apb has one (edge, prdata, pslverr) per access at the edge at which PREADY is sampled
    high (the access edge + 1), or (edge, None, None) for an access that reset leaves unanswered."""
    return _Unit(inputs).run(last_edge)
