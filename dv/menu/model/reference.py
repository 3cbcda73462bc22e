import bisect
import zlib
from dataclasses import dataclass, field

from .kinematics import (ALGO_WORDS, COND_MASK, CUT_WORDS, NUM_ALGOS, NUM_CUTS, NUM_PAIR_CONDS,
                         NUM_SUM_CONDS, PAIR_WORDS, PRESCALE_MASK, Menu, Object, algo_address,
                         conditions, cut_address, cut_bits, fired_bits, pair_address,
                         prescale_address, sum_address)
from .words import (MASK64, classify, decode_header, decode_object, decode_sums, decode_trailer,
                    object_class, record_word)

__all__ = ["Inputs", "Result", "Response", "Event", "ConfigEpisode", "simulate", "access_kind",
           "LATENCY", "DECISION_DELAY", "COND_OFFSET", "ALGO_OFFSET", "PRESCALE_OFFSET",
           "FINAL_OFFSET", "COUNT_OFFSET", "TIMEOUT_AGE", "COUNTER_DELAY", "CONFIG_BOUND",
           "NUM_COUNTERS", "COUNTER_NAMES", "NUM_RATES", "RATE_ACCEPT", "RATE_EVALUATED", "REG",
           "RESET_VALUES", "REGISTER_MASKS", "CONFIG_ADDRESSES"]

# SCHEDULE
LATENCY = 100                         # L
DECISION_DELAY = 20                   # D
COND_OFFSET = 16
ALGO_OFFSET = 17
PRESCALE_OFFSET = 18
FINAL_OFFSET = 19
COUNT_OFFSET = 20
TIMEOUT_AGE = 72
COUNTER_DELAY = 3
CONFIG_BOUND = 3

# OBJECT LIMITS
MAX_WORDS = 64
MAX_JETS = 12
MAX_TAUS = 8

# COUNTERS
STRAY, MISSING_TRAILER, OVER_LENGTH, LENGTH, CRC = range(5)
NUM_COUNTERS = 5
COUNTER_NAMES = ("stray", "missing_trailer", "over_length", "length", "crc")
NUM_RATES = 2 * NUM_ALGOS + 2
RATE_ACCEPT = 2 * NUM_ALGOS
RATE_EVALUATED = 2 * NUM_ALGOS + 1
COUNTER_MAX = 0xFFFFFFFF

# REGISTER MAP
ID_VALUE = 0x4D454E55
VERSION_VALUE = 0x00010000
LATENCY_VALUE = COND_OFFSET << 16 | DECISION_DELAY << 8 | LATENCY
ADDRESS_MASK = 0xFFF

REG = {"ID": 0x000, "VERSION": 0x004, "LATENCY": 0x008, "COUNTER_CLEAR": 0x00C, "CONTROL": 0x010,
       "STATUS": 0x014, "LATCH": 0x018, "FINAL_MASK": 0x020, "VETO_MASK": 0x024}
REG.update({f"SUM{s}": sum_address(s) for s in range(NUM_SUM_CONDS)})
REG.update({f"COUNTER{k}": 0x080 + 4 * k for k in range(NUM_COUNTERS)})
REG.update({f"CUT_{word}{k}": cut_address(k, word) for k in range(NUM_CUTS) for word in CUT_WORDS})
REG.update({f"PAIR_{word}{p}": pair_address(p, word) for p in range(NUM_PAIR_CONDS)
            for word in PAIR_WORDS})
REG.update({f"ALGO_{word}{a}": algo_address(a, word) for a in range(NUM_ALGOS)
            for word in ALGO_WORDS})
REG.update({f"PRESCALE{a}": prescale_address(a) for a in range(NUM_ALGOS)})
REG.update({f"RATE{i}": 0x500 + 4 * i for i in range(NUM_RATES)})

CONSTANTS = {REG["ID"]: ID_VALUE, REG["VERSION"]: VERSION_VALUE, REG["LATENCY"]: LATENCY_VALUE}

# Bits that hold a value in each configuration register
_WORD_MASKS = {"FINAL_MASK": 0xFFFFFFFF, "VETO_MASK": 0xFFFFFFFF, "SUM": 0x800FFFFF,
               "CUT_CTRL": 0xFFFF1F01, "CUT_PT": 0xFFFF, "CUT_ETA": 0x7FF, "PAIR_CTRL": 0xFFF,
               "PAIR_DETA": 0x0FFF0FFF, "PAIR_DPHI": 0x03FF03FF, "PAIR_DR2_MIN": 0x1FFFF,
               "PAIR_DR2_MAX": 0x1FFFF, "PAIR_MASS_MIN": 0xFFFFFFFF,
               "PAIR_MASS_MAX": 0xFFFFFFFF, "ALGO_TRUE": COND_MASK, "ALGO_FALSE": COND_MASK,
               "PRESCALE": PRESCALE_MASK}
REGISTER_MASKS = {address: _WORD_MASKS[name.rstrip("0123456789")] for name, address in REG.items()
                  if name.rstrip("0123456789") in _WORD_MASKS}
CONFIG_ADDRESSES = frozenset(REGISTER_MASKS)

RESET_VALUES = {name: 0 for name in REG}
RESET_VALUES.update({"ID": ID_VALUE, "VERSION": VERSION_VALUE, "LATENCY": LATENCY_VALUE,
                     "STATUS": 1})


def access_kind(address):
    """What an address selects: (kind, index) with kind one of "constant", "clear", "control",
    "status", "latch", "config", "counter", "rate", or ("unmapped", None)."""
    address &= ADDRESS_MASK
    if address & 3:
        return "unmapped", None
    if address in CONSTANTS:
        return "constant", address
    if address == REG["COUNTER_CLEAR"]:
        return "clear", None
    if address == REG["CONTROL"]:
        return "control", None
    if address == REG["STATUS"]:
        return "status", None
    if address == REG["LATCH"]:
        return "latch", None
    if address in CONFIG_ADDRESSES:
        return "config", address
    if REG["COUNTER0"] <= address < REG["COUNTER0"] + 4 * NUM_COUNTERS:
        return "counter", (address - REG["COUNTER0"]) >> 2
    if REG["RATE0"] <= address < REG["RATE0"] + 4 * NUM_RATES:
        return "rate", (address - REG["RATE0"]) >> 2
    return "unmapped", None


WRITABLE = ("clear", "control", "latch", "config")


# STIMULUS AND RESULTS

@dataclass
class Inputs:
    transfers: list = field(default_factory=list)     # (edge, tdata, tlast)
    apb: list = field(default_factory=list)           # (access edge, write, address, wdata, strb)
    resets: list = field(default_factory=list)        # (first low edge, first high edge)

    def put(self, edge, tdata, tlast=0):
        self.transfers.append((edge, int(tdata), int(tlast)))

    def play(self, first_edge, items):
        """One (tdata, tlast) or None per edge from first_edge. Returns the edge after them."""
        for offset, item in enumerate(items):
            if item is not None:
                self.put(first_edge + offset, *item)
        return first_edge + len(items)

    def write(self, edge, address, value, strb=0xF):
        """A write whose access phase is sampled at edge, to an address or a register name."""
        self.apb.append((edge, 1, REG.get(address, address), int(value) & 0xFFFFFFFF, strb))

    def read(self, edge, address):
        self.apb.append((edge, 0, REG.get(address, address), 0, 0))

    def program(self, edge, writes, spacing=3):
        """Writes (address or name, value) pairs from edge, one every spacing edges. Returns the
        edge after the last."""
        for address, value in writes:
            self.write(edge, address, value)
            edge += spacing
        return edge

    def reset(self, first_low, first_high):
        self.resets.append((first_low, first_high))


@dataclass
class Response:
    edge: int                         # PREADY sampled high, or the edge it would have been
    prdata: int = None
    pslverr: int = None
    answered: bool = True


@dataclass
class Event:
    h: int
    header: int
    bx: int
    event_number: int
    run_mode: bool
    crc: int                          # running CRC of the event's words
    restart: bool = False
    c: int = None
    close_reason: str = None          # trailer, header, timeout or reset
    complete: bool = False
    received: int = 0
    missing_trailer: bool = False
    over_length: bool = False
    length: bool = False
    crc_fault: bool = False
    jets: int = 0
    taus: int = 0
    objects: list = field(default_factory=list)       # Object, with cut bits from the close
    has_sums: bool = False
    ht: int = 0
    mhtx: int = 0
    mhty: int = 0
    conditions: int = 0
    fired: int = 0
    passed: int = 0
    accept: bool = False
    evaluated: bool = False
    record_edge: int = None
    record: int = None
    lost: bool = False                # record cut by a reset
    menu: Menu = None                 # configuration the event was decided with

    @property
    def sums(self):
        return self.ht, self.mhtx, self.mhty

    @property
    def flags(self):
        return {"config_mode": not self.run_mode, "crc": self.crc_fault, "length": self.length,
                "over_length": self.over_length, "missing_trailer": self.missing_trailer}

    @property
    def prescale_edge(self):
        return None if self.c is None else self.c + PRESCALE_OFFSET

    @property
    def count_edge(self):
        return None if self.c is None else self.c + COUNT_OFFSET


@dataclass
class ConfigEpisode:
    """A wait for CONFIG_ACTIVE after MODE = 0 took effect at edge mode_edge."""
    mode_edge: int
    low: int = None                   # earliest rise edge still possible
    high: int = None                  # latest rise edge still possible
    rise: int = None                  # decided rise edge
    ended: int = None                 # MODE = 1 or reset before the rise


def _history_at(history, edge, default):
    position = bisect.bisect_right(history, edge, key=lambda entry: entry[0])
    return list(history[position - 1][1]) if position else list(default)


@dataclass
class Result:
    records: list = field(default_factory=list)       # (edge, tdata, tuser, tlast)
    apb: list = field(default_factory=list)           # Response per access, in access order
    events: list = field(default_factory=list)
    counters: list = field(default_factory=lambda: [0] * NUM_COUNTERS)
    counter_updates: list = field(default_factory=list)   # (landing edge, k)
    counter_history: list = field(default_factory=list)   # (edge, counters after it)
    rates: list = field(default_factory=lambda: [0] * NUM_RATES)     # read copies at the end
    running: list = field(default_factory=lambda: [0] * NUM_RATES)
    rate_history: list = field(default_factory=list)      # (edge, copies after it)
    running_history: list = field(default_factory=list)   # (edge, running counts after it)
    latches: list = field(default_factory=list)           # edges at which LATCH took effect
    prescale_history: list = field(default_factory=list)  # (edge, prescale counters after it)
    episodes: list = field(default_factory=list)
    problems: list = field(default_factory=list)
    last_edge: int = None

    def counters_at(self, edge):
        """Fault counters just after edge, as a read at edge + 1 returns them."""
        return _history_at(self.counter_history, edge, [0] * NUM_COUNTERS)

    def rates_at(self, edge):
        """Read copies just after edge, as a RATE read at edge + 1 returns them."""
        return _history_at(self.rate_history, edge, [0] * NUM_RATES)

    def running_at(self, edge):
        return _history_at(self.running_history, edge, [0] * NUM_RATES)

    def prescale_counters_at(self, edge):
        return _history_at(self.prescale_history, edge, [0] * NUM_ALGOS)

    def complete_events(self):
        return [event for event in self.events if event.complete and not event.lost]

    def event_at(self, h):
        """The event whose header was transferred at edge h."""
        return next((event for event in self.events if event.h == h), None)


# EDGE-LEVEL MODEL

class _MenuUnit:
    def __init__(self, inputs, observed, rise):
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
        if rise not in ("latest", "earliest"):
            raise ValueError(f"rise policy {rise!r}")
        self.observed = observed or {}
        self.rise_policy = rise
        self.result = Result()
        self.responses = {}
        self._reset_state()

    def _reset_state(self):
        self.config = dict.fromkeys(CONFIG_ADDRESSES, 0)
        self._menu = None
        self.mode = 0
        self.config_active = True
        self.episode = None
        self.last_run_close = None
        self.armed = False
        self.armed_edge = None
        self.counters = [0] * NUM_COUNTERS
        self.pending_counts = {}      # landing edge: [k, ...]
        self.copies = [0] * NUM_RATES
        self.running = [0] * NUM_RATES
        self.prescale_counters = [0] * NUM_ALGOS
        self.prescale_stage = {}      # edge: event
        self.count_stage = {}         # edge: event
        self.open_event = None
        self.planned = []

    @property
    def menu(self):
        if self._menu is None:
            self._menu = Menu.from_registers(self.config)
        return self._menu

    def run(self, last_edge):
        first_edge = min([0, *self.transfers, *self.accesses, *self.reset_edges])
        result = self.result
        result.counter_history.append((first_edge - 1, (0,) * NUM_COUNTERS))
        result.rate_history.append((first_edge - 1, (0,) * NUM_RATES))
        result.running_history.append((first_edge - 1, (0,) * NUM_RATES))
        result.prescale_history.append((first_edge - 1, (0,) * NUM_ALGOS))
        for edge in range(first_edge, last_edge + 1):
            if edge in self.reset_edges:
                self._reset(edge)
                continue
            mode_before, armed_before = self.mode, self.armed
            write = self._apb_access(edge)
            self._count_faults(edge, write)
            self._prescale(edge)
            self._count_rates(edge, write)
            self._write(edge, write)
            self._frame(edge, mode_before, armed_before)

        self._settle(last_edge)
        result.records += [record for record in self.planned if record[0] <= last_edge]
        result.records.sort(key=lambda record: record[0])
        result.counters = list(self.counters)
        result.rates = list(self.copies)
        result.running = list(self.running)
        result.apb = [self.responses[edge] for edge in self.access_order if edge in self.responses]
        result.last_edge = last_edge
        return result

    def _reset(self, edge):
        # Records already out stay out, every later one is lost
        self.result.records += [record for record in self.planned if record[0] < edge]
        for event in self.result.events:
            if event.record_edge >= edge:
                event.lost = True
        if self.open_event is not None:
            self.open_event.close_reason = "reset"
            self.open_event.c = edge
            self.open_event = None
        if self.episode is not None and self.episode.rise is None:
            self.episode.ended = edge
        if edge in self.accesses:
            self.responses[edge] = Response(edge + 1, answered=False)
        before = (self.counters, self.copies, self.running, self.prescale_counters)
        self._reset_state()
        result = self.result
        if any(before[0]):
            result.counter_history.append((edge, (0,) * NUM_COUNTERS))
        if any(before[1]):
            result.rate_history.append((edge, (0,) * NUM_RATES))
        if any(before[2]):
            result.running_history.append((edge, (0,) * NUM_RATES))
        if any(before[3]):
            result.prescale_history.append((edge, (0,) * NUM_ALGOS))

    # CONFIG_ACTIVE
    def _config_active_before(self, edge, reveals=None):
        """CONFIG_ACTIVE as it stood just before edge. reveals maps an observed response to the
        bit it shows, for an access whose answer depends on it."""
        seen = None
        if reveals is not None and edge in self.observed:
            seen = reveals(self.observed[edge])
        value, free = self._config_active_state(edge, seen)
        if not free and seen is not None and bool(seen) != value:
            episode = self.episode
            window = "" if episode is None or episode.low is None else \
                f", rise window {episode.low} to {episode.high}"
            self.result.problems.append(f"CONFIG_ACTIVE seen {int(bool(seen))} before edge {edge} "
                                        f"where it must be {int(value)}{window}")
        return value

    def _config_active_state(self, edge, seen):
        episode = self.episode
        if episode is None or episode.rise is not None:
            return self.config_active, False
        open_event = self.open_event
        if open_event is not None and open_event.run_mode:
            return False, False
        self._window(episode)
        if edge - 1 >= episode.high:
            self._rise(episode.low if self.rise_policy == "earliest" else episode.high)
            return True, False
        if edge - 1 < episode.low:
            return False, False

        # Either value is legal here: the observed answer decides, else the policy
        if seen is None:
            seen = self.rise_policy == "earliest"
            if seen:
                episode.high = episode.low
        if seen:
            episode.high = min(episode.high, edge - 1)
            self._rise(episode.high)
            return True, True
        episode.low = edge
        return False, True

    def _window(self, episode):
        if episode.low is None:
            base = episode.mode_edge
            if self.last_run_close is not None:
                base = max(base, self.last_run_close + FINAL_OFFSET)
            episode.low, episode.high = base + 1, base + CONFIG_BOUND

    def _settle(self, last_edge):
        # A rise that no access asked about is put on record by the policy
        episode = self.episode
        if episode is None or episode.rise is not None:
            return
        if self.open_event is not None and self.open_event.run_mode:
            return
        self._window(episode)
        rise = episode.low if self.rise_policy == "earliest" else episode.high
        if rise <= last_edge:
            self._rise(rise)

    def _rise(self, edge):
        self.episode.rise = edge
        self.config_active = True

    # APB
    def _apb_access(self, edge):
        """Answers the access at edge and returns it when it is a write that takes effect."""
        access = self.accesses.get(edge)
        if access is None:
            return None
        _, write, address, wdata, strb = access
        # A setup phase sampled in reset, or a completion that falls in reset, is never answered
        if edge - 1 in self.reset_edges or edge + 1 in self.reset_edges:
            self.responses[edge] = Response(edge + 1, answered=False)
            return None
        kind, index = access_kind(address)
        error = kind == "unmapped" or (write and (kind not in WRITABLE or strb != 0xF))
        if not error and write and kind == "config":
            error = not self._config_active_before(
                edge, lambda seen: None if seen[1] is None else not seen[1])
        if error:
            self.responses[edge] = Response(edge + 1, 0, 1)
            return None
        if write:
            self.responses[edge] = Response(edge + 1, 0, 0)
            return access
        self.responses[edge] = Response(edge + 1, self._read(edge, kind, index), 0)
        return None

    def _read(self, edge, kind, index):
        if kind == "constant":
            return CONSTANTS[index]
        if kind in ("clear", "latch"):
            return 0
        if kind == "control":
            return self.mode
        if kind == "status":
            return int(self._config_active_before(
                edge, lambda seen: None if seen[0] is None else seen[0] & 1))
        if kind == "config":
            return self.config[index]
        if kind == "counter":
            return self.counters[index]
        return self.copies[index]

    def _write(self, edge, access):
        if access is None:
            return
        kind, index = access_kind(access[2])
        value = access[3]
        if kind == "config":
            self.config[index] = value & REGISTER_MASKS[index]
            self._menu = None
        elif kind == "control":
            mode = value & 1
            if mode:
                self._write_run_mode(edge)
            elif self.mode:
                self.episode = ConfigEpisode(edge)
                self.result.episodes.append(self.episode)
            self.mode = mode

    def _write_run_mode(self, edge):
        # Settle a rise that fell before this edge, so the episode shows it
        if self.episode is not None and self.episode.rise is None:
            self._settle(edge - 1)
            if self.episode.rise is None:
                self.episode.ended = edge
        self.episode = None
        self.config_active = False
        self.armed = True
        self.armed_edge = edge

    # FAULT COUNTERS
    def _schedule_count(self, edge, k):
        self.pending_counts.setdefault(edge + COUNTER_DELAY, []).append(k)

    def _count_faults(self, edge, access):
        clear = 0
        if access is not None and access_kind(access[2])[0] == "clear":
            clear = access[3]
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
    def _prescale(self, edge):
        event = self.prescale_stage.pop(edge, None)
        if event is None:
            return
        before = list(self.prescale_counters)
        if event.restart:
            self.prescale_counters = [0] * NUM_ALGOS
        if event.evaluated:
            menu = self.menu
            for a, algo in enumerate(menu.algos):
                if not event.fired >> a & 1 or algo.prescale == 0:
                    continue
                count = self.prescale_counters[a] + 1
                if count >= algo.prescale:
                    event.passed |= 1 << a
                    count = 0
                self.prescale_counters[a] = count & PRESCALE_MASK
            event.accept = bool(event.passed & menu.final_mask) and not event.fired & menu.veto_mask
            self.count_stage[event.c + COUNT_OFFSET] = event
        if self.prescale_counters != before:
            self.result.prescale_history.append((edge, tuple(self.prescale_counters)))

        event.record = record_word(event.bx, event.event_number, event.fired, event.passed,
                                   int(event.accept), int(event.evaluated),
                                   int(event.missing_trailer), int(event.over_length),
                                   int(event.length), int(event.crc_fault), int(not event.run_mode),
                                   int(event.restart))
        self.planned.append((event.record_edge, event.record, event.bx, 1))

    def _count_rates(self, edge, access):
        latch = (access is not None and access_kind(access[2])[0] == "latch"
                 and access[3] & 1)
        event = self.count_stage.pop(edge, None)
        if event is None and not latch:
            return
        increments = [0] * NUM_RATES
        if event is not None:
            for a in range(NUM_ALGOS):
                increments[a] = event.fired >> a & 1
                increments[NUM_ALGOS + a] = event.passed >> a & 1
            increments[RATE_ACCEPT] = int(event.accept)
            increments[RATE_EVALUATED] = 1
        result = self.result
        if latch:
            self.copies = list(self.running)
            self.running = increments
            result.latches.append(edge)
            result.rate_history.append((edge, tuple(self.copies)))
        else:
            self.running = [min(count + inc, COUNTER_MAX)
                            for count, inc in zip(self.running, increments)]
        result.running_history.append((edge, tuple(self.running)))

    # FRAMER
    def _open(self, edge, word, mode, armed):
        header = decode_header(word)
        event = Event(edge, word, header["bx"], header["event_number"], bool(mode),
                      zlib.crc32(word.to_bytes(8, "little")))
        event.record_edge = edge + LATENCY
        if event.run_mode and armed:
            event.restart = True
            # A MODE = 1 write at this very edge arms the next run-mode header
            if self.armed_edge != edge:
                self.armed = False
        self.result.events.append(event)
        self.open_event = event

    def _close(self, edge, reason):
        event = self.open_event
        self.open_event = None
        event.c = edge
        event.close_reason = reason
        event.complete = reason == "trailer"
        if not event.complete:
            event.missing_trailer = True
            self._schedule_count(edge, MISSING_TRAILER)
        if event.run_mode:
            self.last_run_close = edge

        # Registers cannot change while a run-mode event is in flight
        menu = event.menu = self.menu
        event.objects = [Object(o.object_type, o.pt, o.eta, o.phi, o.quality,
                                cut_bits(menu.cuts, o), o.index) for o in event.objects]
        event.conditions = conditions(menu, event.objects, event.ht, event.mhtx, event.mhty)
        if event.run_mode:
            event.fired = fired_bits(menu, event.conditions)
            event.evaluated = event.complete and not event.length and not event.crc_fault
        self.prescale_stage[edge + PRESCALE_OFFSET] = event

    def _over_length(self, edge, event):
        if not event.over_length:
            event.over_length = True
            self._schedule_count(edge, OVER_LENGTH)

    def _frame(self, edge, mode, armed):
        transfer = self.transfers.get(edge)
        word, last = transfer if transfer is not None else (None, None)
        kind = classify(word, last) if transfer is not None else None
        event = self.open_event

        # Timeout at age 72, unless a well-formed trailer or header is sampled at that edge
        if (event is not None and edge - event.h >= TIMEOUT_AGE
                and kind not in ("trailer", "header")):
            self._close(edge, "timeout")
            event = None

        if transfer is None:
            return
        if event is None:
            if kind == "header":
                self._open(edge, word, mode, armed)
            else:
                self._schedule_count(edge, STRAY)
            return

        if kind == "header":
            self._close(edge, "header")
            self._open(edge, word, mode, armed)
            return

        if kind == "trailer":
            trailer = decode_trailer(word)
            event.length = trailer["count"] != event.received
            event.crc_fault = trailer["crc"] != event.crc
            if event.length:
                self._schedule_count(edge, LENGTH)
            if event.crc_fault:
                self._schedule_count(edge, CRC)
            self._close(edge, "trailer")
            return

        # Object words and malformed words are both in the CRC
        event.crc = zlib.crc32(word.to_bytes(8, "little"), event.crc)
        if kind is None:
            self._schedule_count(edge, STRAY)
            return
        event.received += 1
        self._object(edge, event, word)

    def _object(self, edge, event, word):
        # The first rule that matches decides: a word past the 64th is only over-length.
        name = object_class(word)
        if event.received > MAX_WORDS:
            self._over_length(edge, event)
            return
        if name == "malformed":
            self._schedule_count(edge, STRAY)
            return

        if name == "sums":
            if event.has_sums:
                self._over_length(edge, event)
                return
            sums = decode_sums(word)
            event.has_sums = True
            event.ht, event.mhtx, event.mhty = sums["ht"], sums["mhtx"], sums["mhty"]
            return

        if name == "jet":
            if event.jets >= MAX_JETS:
                self._over_length(edge, event)
                return
            event.jets += 1
        else:
            if event.taus >= MAX_TAUS:
                self._over_length(edge, event)
                return
            event.taus += 1
        fields = decode_object(word)
        event.objects.append(Object(fields["object_type"], fields["pt"], fields["eta"],
                                    fields["phi"], fields["quality"], 0, len(event.objects)))


def simulate(inputs, last_edge, observed=None, rise="latest"):
    """Every record, APB response and counter value from the implied reset up to last_edge.

    observed maps the access edge of a transfer to the (prdata, pslverr) seen on the ports. It
    decides CONFIG_ACTIVE where the specification allows either value: a STATUS read, or a
    configuration write, in the edges between the earliest and the latest legal rise. Without an
    observation the rise is taken at the latest legal edge ("latest") or at the earliest
    ("earliest")."""
    return _MenuUnit(inputs, observed, rise).run(last_edge)
