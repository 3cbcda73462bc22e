import bisect
import zlib
from dataclasses import dataclass, field

from .forest import (BIAS_WIDTH, LEAF_BASE, LEAF_WIDTH, NODE_BASE, NUM_WORKING_POINTS, TABLE_END,
                     TREE_STRIDE, WORKING_POINT_WIDTH, Forest, decode_node_register,
                     node_register)
from .words import (CRC_MASK, MASK64, classify, crc32_words, decode_feature_word, decode_header,
                    decode_trailer, output_trailer_word, result_word, to_signed)

__all__ = ["Inputs", "Result", "Response", "Event", "Jet", "simulate", "LATENCY", "ENTRY_OFFSET",
           "RELEASE_DELAY", "TIMEOUT_AGE", "COUNTER_DELAY", "CONFIG_BOUND", "NUM_COUNTERS",
           "COUNTER_NAMES", "REG", "RESET_VALUES", "access_kind"]

# SCHEDULE
LATENCY = 104                         # L
ENTRY_OFFSET = 24                     # E
RELEASE_DELAY = 76                    # P
TIMEOUT_AGE = 72
COUNTER_DELAY = 3
CONFIG_BOUND = 28
USED_MAX = 64
WORDS_PER_JET = 4
COUNTER_MAX = 0xFFFFFFFF

# COUNTERS
STRAY, MISSING_TRAILER, OVER_LENGTH, LENGTH, CRC, BROKEN_JET = range(6)
NUM_COUNTERS = 6
COUNTER_NAMES = ("stray", "missing_trailer", "over_length", "length", "crc", "broken_jet")

# REGISTER MAP
REG = {"ID": 0x000, "VERSION": 0x004, "LATENCY": 0x008, "COUNTER_CLEAR": 0x00C, "CONTROL": 0x010,
       "STATUS": 0x014, "BIAS": 0x018}
REG.update({f"WP{k}": 0x01C + 4 * k for k in range(NUM_WORKING_POINTS)})
REG.update({f"COUNTER{k}": 0x080 + 4 * k for k in range(NUM_COUNTERS)})

ID_VALUE = 0x54414720
VERSION_VALUE = 0x00010000
LATENCY_VALUE = RELEASE_DELAY << 16 | ENTRY_OFFSET << 8 | LATENCY
CONSTANTS = {REG["ID"]: ID_VALUE, REG["VERSION"]: VERSION_VALUE, REG["LATENCY"]: LATENCY_VALUE}

RESET_VALUES = {"ID": ID_VALUE, "VERSION": VERSION_VALUE, "LATENCY": LATENCY_VALUE,
                "COUNTER_CLEAR": 0, "CONTROL": 0, "STATUS": 1, "BIAS": 0}
RESET_VALUES.update({f"WP{k}": 0 for k in range(NUM_WORKING_POINTS)})
RESET_VALUES.update({f"COUNTER{k}": 0 for k in range(NUM_COUNTERS)})

BIAS_MASK = (1 << BIAS_WIDTH) - 1
WORKING_POINT_MASK = (1 << WORKING_POINT_WIDTH) - 1
LEAF_MASK = (1 << LEAF_WIDTH) - 1
ADDRESS_MASK = 0x3FFF


def access_kind(address):
    """What an address selects: (kind, index) with kind one of "constant", "clear", "control",
    "status", "bias", "wp", "counter", "node", "leaf", or ("unmapped", None)."""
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
    if address == REG["BIAS"]:
        return "bias", None
    if REG["WP0"] <= address < REG["WP0"] + 4 * NUM_WORKING_POINTS:
        return "wp", (address - REG["WP0"]) >> 2
    if REG["COUNTER0"] <= address < REG["COUNTER0"] + 4 * NUM_COUNTERS:
        return "counter", (address - REG["COUNTER0"]) >> 2
    if NODE_BASE <= address < LEAF_BASE:
        tree, entry = divmod((address - NODE_BASE) >> 2, TREE_STRIDE >> 2)
        return ("node", (tree, entry)) if entry < 15 else ("unmapped", None)
    if LEAF_BASE <= address < TABLE_END:
        return "leaf", divmod((address - LEAF_BASE) >> 2, TREE_STRIDE >> 2)
    return "unmapped", None


GATED = ("bias", "wp", "node", "leaf")
WRITABLE = ("clear", "control") + GATED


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

    def reset(self, first_low, first_high):
        self.resets.append((first_low, first_high))


@dataclass
class Response:
    edge: int                         # PREADY sampled high, or the edge it would have been
    prdata: int = None                # None: any value, which happens for undefined table entries
    pslverr: int = None
    answered: bool = True


@dataclass
class Jet:
    ordinal: int
    edge: int                         # t4, the edge of the word with index 3
    features: list
    score: int = None
    passes: int = None
    word: int = None


@dataclass
class Event:
    t_h: int
    header: int
    bx: int
    event_number: int
    run_mode: bool
    crc: int
    close_edge: int = None
    close_reason: str = None          # trailer, header, timeout or reset
    complete: bool = False
    received: int = 0
    used: int = 0
    over_length: bool = False
    length: bool = False
    crc_fault: bool = False
    broken_jet: bool = False
    jets: list = field(default_factory=list)
    partial: list = field(default_factory=list)       # words of the jet being built
    skipping: bool = False
    words: list = field(default_factory=list)         # (edge, tdata, tuser, tlast) planned
    lost: bool = False                # planned words cut by a reset


@dataclass
class ConfigEpisode:
    """A wait for CONFIG_ACTIVE after MODE = 0 took effect at edge mode_edge."""
    mode_edge: int
    low: int = None                   # earliest rise edge still possible
    high: int = None                  # latest rise edge still possible
    rise: int = None                  # decided rise edge
    ended: int = None                 # MODE = 1 or reset before the rise


@dataclass
class Result:
    words: list = field(default_factory=list)         # (edge, tdata or None, tuser, tlast)
    apb: list = field(default_factory=list)           # Response per access, in access order
    events: list = field(default_factory=list)
    counters: list = field(default_factory=lambda: [0] * NUM_COUNTERS)
    counter_updates: list = field(default_factory=list)   # (landing edge, k)
    counter_history: list = field(default_factory=list)   # (edge, counters after it)
    episodes: list = field(default_factory=list)
    problems: list = field(default_factory=list)
    last_edge: int = None

    def counters_at(self, edge):
        """Counters just after edge, as a read at edge + 1 returns them."""
        position = bisect.bisect_right(self.counter_history, edge, key=lambda entry: entry[0])
        return list(self.counter_history[position - 1][1]) if position else [0] * NUM_COUNTERS

    def complete_events(self):
        return [event for event in self.events if event.complete and not event.lost]


# EDGE-LEVEL MODEL

class _Tagger:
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
        self.observed = observed or {}
        self.rise_policy = rise
        self.result = Result()
        self.responses = {}
        self.forest = Forest()
        self._reset_state()

    def _reset_state(self):
        self.forest.forget_tables()
        self.forest.bias = 0
        self.forest.working_points = [0] * NUM_WORKING_POINTS
        self.mode = 0
        self.config_active = True
        self.episode = None
        self.last_run_close = None
        self.counters = [0] * NUM_COUNTERS
        self.pending_counts = {}      # landing edge: [k, ...]
        self.open_event = None
        self.planned = []

    def run(self, last_edge):
        first_edge = min([0, *self.transfers, *self.accesses, *self.reset_edges])
        self.result.counter_history.append((first_edge - 1, (0,) * NUM_COUNTERS))
        for edge in range(first_edge, last_edge + 1):
            if edge in self.reset_edges:
                self._reset(edge)
                continue
            mode_before = self.mode
            write = self._apb_access(edge)
            self._count(edge, write)
            self._write(edge, write)
            self._frame(edge, mode_before)

        result = self.result
        result.words += [word for word in self.planned if word[0] <= last_edge]
        result.words.sort(key=lambda word: word[0])
        result.counters = list(self.counters)
        result.apb = [self.responses[edge] for edge in self.access_order if edge in self.responses]
        result.last_edge = last_edge
        return result

    def _reset(self, edge):
        # Words already out stay out, the rest of every output event is lost
        self.result.words += [word for word in self.planned if word[0] < edge]
        for event in self.result.events:
            if any(word[0] >= edge for word in event.words):
                event.lost = True
        if self.open_event is not None:
            self.open_event.close_reason = "reset"
            self.open_event.close_edge = edge
            self.open_event = None
        if self.episode is not None and self.episode.rise is None:
            self.episode.ended = edge
        if edge in self.accesses:
            self.responses[edge] = Response(edge + 1, answered=False)
        changed = self.counters != [0] * NUM_COUNTERS
        self._reset_state()
        if changed:
            self.result.counter_history.append((edge, (0,) * NUM_COUNTERS))

    # CONFIG_ACTIVE
    def _config_active_before(self, edge, reveals=None):
        """CONFIG_ACTIVE as it stood just before edge. reveals maps an observed response to the
        bit it shows, for an access whose answer depends on it."""
        episode = self.episode
        if episode is None or episode.rise is not None:
            return self.config_active
        open_event = self.open_event
        if open_event is not None and open_event.run_mode:
            return False
        base = max(episode.mode_edge, self.last_run_close if self.last_run_close is not None
                   else episode.mode_edge)
        if episode.low is None:
            episode.low, episode.high = base + 1, base + CONFIG_BOUND
        if edge - 1 >= episode.high:
            self._rise(episode.high)
            return True
        if edge - 1 < episode.low:
            return False

        # Either value is legal here: the observed answer decides, else the policy
        seen = None
        if reveals is not None and edge in self.observed:
            seen = reveals(self.observed[edge])
        if seen is None:
            seen = self.rise_policy == "earliest"
            if seen:
                episode.high = episode.low
        if seen:
            episode.high = min(episode.high, edge - 1)
            self._rise(episode.high)
            return True
        episode.low = edge
        return False

    def _rise(self, edge):
        self.episode.rise = edge
        self.config_active = True

    def _start_episode(self, edge):
        self.episode = ConfigEpisode(edge)
        self.result.episodes.append(self.episode)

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
        if not error and kind in GATED:
            error = not self._config_active_before(edge, lambda seen: not seen[1])
        if error:
            self.responses[edge] = Response(edge + 1, 0, 1)
            return None
        if write:
            self.responses[edge] = Response(edge + 1, 0, 0)
            return access
        self.responses[edge] = Response(edge + 1, self._read(edge, kind, index), 0)
        return None

    def _read(self, edge, kind, index):
        forest = self.forest
        if kind == "constant":
            return CONSTANTS[index]
        if kind == "clear":
            return 0
        if kind == "control":
            return self.mode
        if kind == "status":
            return int(self._config_active_before(edge, lambda seen: seen[0] & 1
                                                  if seen[0] is not None else None))
        if kind == "bias":
            return forest.bias & BIAS_MASK
        if kind == "wp":
            return forest.working_points[index] & WORKING_POINT_MASK
        if kind == "counter":
            return self.counters[index]
        tree, entry = index
        if kind == "node":
            node = forest.nodes[tree][entry]
            return None if node is None else node_register(*node)
        value = forest.leaves[tree][entry]
        return None if value is None else value & LEAF_MASK

    def _write(self, edge, access):
        if access is None:
            return
        kind, index = access_kind(access[2])
        value = access[3]
        forest = self.forest
        if kind == "control":
            mode = value & 1
            if mode:
                if self.episode is not None and self.episode.rise is None:
                    self.episode.ended = edge
                self.episode = None
                self.config_active = False
            elif self.mode:
                self._start_episode(edge)
            self.mode = mode
        elif kind == "bias":
            forest.bias = to_signed(value & BIAS_MASK, BIAS_WIDTH)
        elif kind == "wp":
            forest.working_points[index] = to_signed(value & WORKING_POINT_MASK, WORKING_POINT_WIDTH)
        elif kind == "node":
            tree, entry = index
            forest.nodes[tree][entry] = decode_node_register(value)
        elif kind == "leaf":
            tree, entry = index
            forest.leaves[tree][entry] = to_signed(value & LEAF_MASK, LEAF_WIDTH)

    # COUNTERS
    def _schedule_count(self, edge, k):
        self.pending_counts.setdefault(edge + COUNTER_DELAY, []).append(k)

    def _count(self, edge, access):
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

    # FRAMER
    def _open(self, edge, word, mode):
        header = decode_header(word)
        event = Event(edge, word, header["bx"], header["event_number"], bool(mode),
                      zlib.crc32(word.to_bytes(8, "little")))
        self.result.events.append(event)
        self.open_event = event

    def _close(self, edge, reason):
        event = self.open_event
        self.open_event = None
        event.close_edge = edge
        event.close_reason = reason
        event.complete = reason == "trailer"
        if event.run_mode:
            self.last_run_close = edge
        if event.complete:
            self._plan(event)
        else:
            self._schedule_count(edge, MISSING_TRAILER)

    def _break(self, edge, event):
        if not event.broken_jet:
            event.broken_jet = True
            self._schedule_count(edge, BROKEN_JET)

    def _frame(self, edge, mode):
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
                self._open(edge, word, mode)
            else:
                self._schedule_count(edge, STRAY)
            return

        if kind == "header":
            self._close(edge, "header")
            self._open(edge, word, mode)
            return

        if kind == "trailer":
            trailer = decode_trailer(word)
            event.length = trailer["count"] != event.received
            event.crc_fault = trailer["crc"] != event.crc
            if event.length:
                self._schedule_count(edge, LENGTH)
            if event.crc_fault:
                self._schedule_count(edge, CRC)
            if event.partial or event.skipping:
                self._break(edge, event)
            self._close(edge, "trailer")
            return

        # Feature words and malformed words are both in the CRC
        event.crc = zlib.crc32(word.to_bytes(8, "little"), event.crc)
        if kind != "feature":
            self._schedule_count(edge, STRAY)
            return
        event.received += 1
        if event.received <= USED_MAX:
            event.used += 1
            self._assemble(edge, event, word)
        elif event.received == USED_MAX + 1:
            event.over_length = True
            self._schedule_count(edge, OVER_LENGTH)

    # JETS
    def _assemble(self, edge, event, word):
        index = decode_feature_word(word)["index"]
        if event.skipping:
            if index != 0:
                return
            event.skipping = False
        elif index != len(event.partial):
            self._break(edge, event)
            event.partial = []
            if index != 0:
                event.skipping = True
                return
        event.partial.append(word)
        if index < WORDS_PER_JET - 1:
            return

        features = [f for w in event.partial for f in decode_feature_word(w)["features"]]
        event.partial = []
        jet = Jet(len(event.jets), edge, features)
        event.jets.append(jet)
        if event.run_mode:
            # Tables and registers cannot change while a run-mode jet is in flight
            forest = self.forest
            jet.score = forest.score(features)
            if jet.score is not None:
                jet.passes = forest.passes(jet.score)
                jet.word = result_word(jet.ordinal, jet.passes, jet.score, features[1], features[0])

    # OUTPUT
    def _plan(self, event):
        bx = event.bx
        results = list(event.jets) if event.run_mode else []
        words = [(event.t_h + LATENCY, event.header, bx, 0)]
        words += [(jet.edge + LATENCY, jet.word, bx, 0) for jet in results]
        trailer = None
        if all(jet.word is not None for jet in results):
            crc = crc32_words([event.header] + [jet.word for jet in results])
            if event.length or event.crc_fault:
                crc ^= CRC_MASK
            trailer = output_trailer_word(len(results), crc, config_mode=int(not event.run_mode),
                                          broken_jet=int(event.broken_jet),
                                          crc_flag=int(event.crc_fault), length=int(event.length),
                                          over_length=int(event.over_length))
        else:
            self.result.problems.append(f"event at edge {event.t_h} scored with undefined tables")
        words.append((event.close_edge + LATENCY, trailer, bx, 1))
        event.words = words
        self.planned += words


def simulate(inputs, last_edge, observed=None, rise="latest"):
    """Every output word, APB response and counter value from the implied reset up to last_edge.

    observed maps the access edge of a transfer to the (prdata, pslverr) seen on the ports. It
    decides CONFIG_ACTIVE where the specification allows either value: a STATUS read, or an
    otherwise legal access to a table, BIAS or a working point, in the edges between the earliest
    and the latest legal rise. Without an observation the rise is taken at the latest legal edge
    ("latest") or at the earliest ("earliest")."""
    return _Tagger(inputs, observed, rise).run(last_edge)
