import zlib
from dataclasses import dataclass, field

from rjec_model import Config, Engine, Tables, header_word, jet_word, trailer_word
from rjec_model.tables import inverse_width
from stimulus import random_jet

MASK64 = (1 << 64) - 1
RESERVED = {0b01: ((1 << 9) - 1) << 53, 0b10: ((1 << 6) - 1) << 56, 0b11: ((1 << 23) - 1) << 39}
JETS_FORWARDED_MAX = 64
RECEIVED_MAX = 127

# Counter indexes, as in the register header
STRAY, MISSING, OVER_LENGTH, LENGTH, CRC, BAD_RHO, ETA_RANGE, EVENTS = range(8)
COUNTER_NAMES = ("stray", "missing trailer", "over-length", "length", "CRC", "bad rho", "eta range",
                 "events")

# Event flag bits
FLAG_MISSING, FLAG_OVER_LENGTH, FLAG_LENGTH, FLAG_CRC, FLAG_BAD_RHO, FLAG_ETA, FLAG_CONFIG = \
    (1 << n for n in range(7))

FAULT_CLASSES = ("truncated", "over_length", "bad_crc", "missing_trailer_header",
                 "missing_trailer_timeout", "stray_outside", "malformed_inside", "bad_rho", "eta_range")
MALFORMED_KINDS = ("wrong_kind", "jet_reserved", "header_reserved", "trailer_reserved", "jet_tlast",
                   "trailer_no_tlast", "header_tlast")
OUTSIDE_KINDS = MALFORMED_KINDS + ("jet", "trailer")


# WORDS
def well_formed(data, last):
    kind = data >> 62
    if kind == 0 or data & RESERVED[kind]:
        return False
    return bool(last) == (kind == 0b11)


def word_kind(data, last):
    if not well_formed(data, last):
        return "malformed"
    return {0b01: "jet", 0b10: "header", 0b11: "trailer"}[data >> 62]


def crc_of(words):
    return zlib.crc32(b"".join((w & MASK64).to_bytes(8, "little") for w in words))


def random_header(rng):
    return header_word(rng.randrange(0x1000), rng.randrange(0x1000000), rng.randrange(0x1000),
                       rng.randrange(256))


def bad_word(rng, kind):
    """A (data, last) pair that is malformed, or outside an event a stray well-formed jet or trailer."""
    if kind == "wrong_kind":
        word = rng.choice((0, rng.getrandbits(62))), rng.randrange(2)
    elif kind == "jet_reserved":
        word = jet_word(*random_jet(rng)) | 1 << rng.randrange(53, 62), 0
    elif kind == "header_reserved":
        word = random_header(rng) | 1 << rng.randrange(56, 62), 0
    elif kind == "trailer_reserved":
        word = trailer_word(rng.randrange(128), rng.getrandbits(32)) | 1 << rng.randrange(39, 62), 1
    elif kind == "jet_tlast":
        word = jet_word(*random_jet(rng)), 1
    elif kind == "trailer_no_tlast":
        word = trailer_word(rng.randrange(128), rng.getrandbits(32)), 0
    elif kind == "header_tlast":
        word = random_header(rng), 1
    elif kind == "jet":
        word = jet_word(*random_jet(rng)), 0
    elif kind == "trailer":
        word = trailer_word(rng.randrange(128), rng.getrandbits(32)), 1
    else:
        raise ValueError(kind)
    assert word_kind(*word) != "header", f"{kind} made a well-formed header"
    if kind in MALFORMED_KINDS:
        assert word_kind(*word) == "malformed", f"{kind} made a well-formed word"
    return word


def unpack_jet(data):
    eta = (data >> 16) & 0x7FF
    return {"pt": data & 0xFFFF, "eta": eta - 0x800 if eta >> 10 else eta, "phi": (data >> 27) & 0x3FF,
            "area": (data >> 37) & 0xFF, "quality": (data >> 45) & 0xFF}


# TABLES
def narrowed_edges(tables, rng):
    """A copy of tables whose edges stop short of the eta range, so legal jets can be eta-clamped."""
    low = rng.randint(-1010, -930)
    high = rng.randint(930, 1010)
    edges = [round(low + (edge + 1024) * (high - low) / 2048) for edge in tables.edges]
    assert all(b > a for a, b in zip(edges, edges[1:]))
    invw = [inverse_width(edges[b + 1] - edges[b]) for b in range(64)]
    return Tables(edges, invw, tables.factor, tables.knots, tables.grid, tables.coef)


def clamp_eta(edges, eta):
    if eta < edges[0]:
        value = edges[0]
    elif eta >= edges[64]:
        value = edges[64] - 1
    else:
        return eta, False
    value &= 0x7FF
    return (value - 0x800 if value >> 10 else value), True


# EXPECTED CLOSURES
@dataclass
class Closure:
    """What one event must give at the ports, worked out from the stimulus alone."""
    close: int                     # edge of the closing word or the timeout
    bx: int
    number: int
    flags: int
    received: int
    forwarded: int
    rho: int                       # after the RHO_LIMIT clamp
    vertices: int
    jets: list = field(default_factory=list)     # (edge in, index, fields after the eta clamp, clamped)
    label: str = ""

    @property
    def end_tdata(self):
        return ((0b11 << 62) | (self.flags << 50) | (self.forwarded << 43) | (self.received << 36)
                | (self.number << 12) | self.bx)


def closure_of(header_edge, data, close, flags, jets, config, tables, run_mode=True, label=""):
    """Closure of an event opened by header data at header_edge, jets given as (edge, jet word)."""
    rho = (data >> 8) & 0xFFF
    if rho > config.rho_limit:
        flags |= FLAG_BAD_RHO
    if not run_mode:
        flags |= FLAG_CONFIG
    forwarded = []
    if run_mode:
        for index, (edge, word) in enumerate(jets[:JETS_FORWARDED_MAX]):
            fields = unpack_jet(word)
            fields["eta"], clamped = clamp_eta(tables.edges, fields["eta"])
            if clamped:
                flags |= FLAG_ETA
            forwarded.append((edge, index, fields, clamped))
    if len(jets) > JETS_FORWARDED_MAX:
        flags |= FLAG_OVER_LENGTH
    return Closure(close=close, bx=(data >> 44) & 0xFFF, number=(data >> 20) & 0xFFFFFF, flags=flags,
                   received=min(len(jets), RECEIVED_MAX), forwarded=len(forwarded),
                   rho=min(rho, config.rho_limit), vertices=data & 0xFF, jets=forwarded, label=label)


def counts_of(closures):
    """Counter increments that the closures alone account for (stray words are added by the caller)."""
    counts = [0] * 8
    for closure in closures:
        counts[EVENTS] += 1
        for k, flag in ((MISSING, FLAG_MISSING), (OVER_LENGTH, FLAG_OVER_LENGTH), (LENGTH, FLAG_LENGTH),
                        (CRC, FLAG_CRC), (BAD_RHO, FLAG_BAD_RHO)):
            counts[k] += bool(closure.flags & flag)
        counts[ETA_RANGE] += sum(1 for *_, clamped in closure.jets if clamped)
    return counts


def flag_text(flags):
    names = ("missing", "over_length", "length", "crc", "bad_rho", "eta", "config")
    return "+".join(name for n, name in enumerate(names) if flags >> n & 1) or "none"


def check_closures(record, closures, latency, summary_latency, limit=20):
    """Compares every end beat, summary and jet beat in the record with the closures, in order."""
    problems = []

    def report(text):
        if len(problems) < limit:
            problems.append(text)

    ends = [beat for beat in record.jets if beat[3]]
    if len(ends) != len(closures):
        report(f"{len(ends)} end beats for {len(closures)} events")
    for closure, (edge, tdata, tuser, _) in zip(closures, ends):
        where = f"event {closure.number:#x} ({closure.label}, closed at edge {closure.close})"
        if edge != closure.close + latency:
            report(f"{where}: end beat at edge {edge}, expected {closure.close + latency}")
        if tuser != closure.bx:
            report(f"{where}: end beat TUSER {tuser:#x}, expected BX {closure.bx:#x}")
        if tdata != closure.end_tdata:
            report(f"{where}: end beat {tdata:#018x}, expected {closure.end_tdata:#018x} "
                   f"(flags {flag_text(tdata >> 50 & 0x7F)} / {flag_text(closure.flags)}, "
                   f"forwarded {tdata >> 43 & 0x7F} / {closure.forwarded}, "
                   f"received {tdata >> 36 & 0x7F} / {closure.received})")

    if len(record.summaries) != len(closures):
        report(f"{len(record.summaries)} summaries for {len(closures)} events")
    for closure, (edge, tdata) in zip(closures, record.summaries):
        where = f"event {closure.number:#x} ({closure.label})"
        if edge != closure.close + summary_latency:
            report(f"{where}: summary at edge {edge}, expected {closure.close + summary_latency}")
        seen = (tdata & 0xFFF, tdata >> 12 & 0xFFFFFF, tdata >> 36 & 0xFFF, tdata >> 48 & 0xFF,
                tdata >> 56 & 0x7F, tdata >> 63 & 0x7F, tdata >> 70 & 0x7F)
        want = (closure.bx, closure.number, closure.rho, closure.vertices, closure.received,
                closure.forwarded, closure.flags)
        if seen != want:
            report(f"{where}: summary (bx, number, rho, vertices, received, forwarded, flags) "
                   f"{seen}, expected {want}")
        if closure.forwarded == 0 and tdata >> 77:
            report(f"{where}: summary of an event without forwarded jets has sums or list entries")

    expected = [(edge + latency, closure, index, fields, clamped)
                for closure in closures for edge, index, fields, clamped in closure.jets]
    seen = [beat for beat in record.jets if not beat[3]]
    if len(seen) != len(expected):
        report(f"{len(seen)} jet beats for {len(expected)} forwarded jets")
    for (edge, closure, index, fields, clamped), (got_edge, tdata, tuser, _) in zip(expected, seen):
        where = f"jet {index} of event {closure.number:#x} ({closure.label})"
        eta = tdata >> 16 & 0x7FF
        got = (got_edge, tuser, tdata >> 62, tdata >> 37 & 0x3F, tdata >> 27 & 0x3FF,
               eta - 0x800 if eta >> 10 else eta, tdata >> 43 & 0xFF, tdata >> 51 & 1)
        want = (edge, closure.bx, 0b01, index, fields["phi"], fields["eta"], fields["quality"], int(clamped))
        if got != want:
            report(f"{where}: (edge, TUSER, kind, index, phi, eta, quality, eta clamped) {got}, "
                   f"expected {want}")
    return problems


# CORRUPTED STREAMS
@dataclass
class Planned:
    """One event of a generated stream, with stream indexes counted from the first item."""
    header: int                   # header word
    fault: str = None
    variant: str = None
    header_at: int = None
    close_at: int = None
    reason: str = None
    flags: int = 0
    jets: list = field(default_factory=list)        # (index, word) of every jet received
    strays: int = 0                                 # stray words this event accounts for


class StreamBuilder:
    """Builds a run-mode stream of events, one in fault_every corrupted, with bubbles everywhere."""

    def __init__(self, rng, tables, config, first_number=1, bubble_rate=0.08):
        self.rng = rng
        self.tables = tables
        self.config = config
        self.number = first_number
        self.bubble_rate = bubble_rate
        self.items = []
        self.events = []
        self.variants = {}

    # PLACEMENT
    def _put(self, item):
        self.items.append(item)
        return len(self.items) - 1

    def _bubbles(self, count):
        self.items.extend([None] * count)

    def _gap(self, previous):
        """Bubbles before a header, closing a previous event that still waits for its header or timeout."""
        rng = self.rng
        timeout = self.config.event_timeout
        if previous is None or previous.reason == "trailer":
            self._bubbles(rng.choice((0, 0, 1, 2, rng.randint(0, 6))))
            return
        if previous.reason == "header":
            room = previous.header_at + timeout - len(self.items)
            self._bubbles(min(rng.choice((0, 0, 1, 3)), room))
            previous.close_at = len(self.items)
            return
        # closed by the timeout
        edge = previous.header_at + timeout
        previous.close_at = edge
        self._bubbles(edge - len(self.items))
        if previous.variant == "word_at_timeout":
            self._put(bad_word(rng, rng.choice(("jet", "jet_reserved", "wrong_kind", "trailer_no_tlast"))))
            previous.strays += 1
        elif previous.variant == "header_at_timeout":
            previous.reason = "header"
            return
        else:
            self._bubbles(1)
        self._bubbles(rng.randint(0, 3))

    def _header(self, fault):
        rng = self.rng
        limit = self.config.rho_limit
        if fault == "bad_rho":
            rho = rng.choice((limit + 1, 0xFFF, rng.randint(limit + 1, 0xFFF)))
        else:
            rho = rng.choice((limit, rng.randint(0, min(limit, 600)), rng.randint(0, min(limit, 600))))
        bx = rng.randrange(0x1000)
        word = header_word(bx, self.number & 0xFFFFFF, rho, rng.randrange(256))
        self.number += 1
        return word

    def _jet_count(self, fault):
        rng = self.rng
        timeout = self.config.event_timeout or 255
        if fault == "over_length":
            return rng.randint(JETS_FORWARDED_MAX + 1, min(timeout - 1, 140))
        count = rng.choice((0, 1, 64, rng.randint(0, 64), rng.randint(0, 64)))
        if fault in ("missing_trailer_header", "missing_trailer_timeout"):
            count = min(count, timeout - 4)
        if fault in ("truncated", "bad_crc", "eta_range"):
            count = max(count, 1)
        return count

    def _jets(self, count, fault):
        """Jets inside the edges, except for the eta-range fault and past the 64th jet."""
        rng = self.rng
        edges = self.tables.edges
        jets = []
        for index in range(count):
            pt, eta, phi, area, quality = random_jet(rng, self.tables)
            if index < JETS_FORWARDED_MAX and not edges[0] <= eta < edges[64]:
                eta = rng.choice((edges[0], edges[64] - 1, rng.randrange(edges[0], edges[64])))
            jets.append([pt, eta, phi, area, quality])
        if fault == "eta_range":
            forwarded = min(count, JETS_FORWARDED_MAX)
            for index in rng.sample(range(forwarded), rng.randint(1, min(3, forwarded))):
                jets[index][1] = rng.choice((-1024, 1023, edges[0] - 1, edges[64],
                                             rng.randint(-1024, edges[0] - 1), rng.randint(edges[64], 1023)))
        return jets

    # ONE EVENT
    def event(self, fault, previous):
        rng = self.rng
        timeout = self.config.event_timeout
        self._gap(previous)
        header = self._header(fault)
        planned = Planned(header=header, fault=fault)

        jets = [jet_word(*jet) for jet in self._jets(self._jet_count(fault), fault)]
        body = [(word, 0) for word in jets]
        intended = list(body)
        if fault == "truncated":
            for _ in range(rng.randint(1, min(len(body), 4))):
                body.pop(rng.randrange(len(body)))
        if fault == "malformed_inside":
            for _ in range(rng.randint(1, 2)):
                kind = rng.choice(MALFORMED_KINDS)
                self.variants[kind] = self.variants.get(kind, 0) + 1
                body.insert(rng.randint(0, len(body)), bad_word(rng, kind))
                planned.strays += 1

        # bubbles inside, kept clear of the timeout
        room = timeout - len(body) - 2 if timeout else 1000
        inside = min(room, sum(1 for _ in range(len(body) + 1) if rng.random() < self.bubble_rate))
        slots = sorted(rng.randint(0, len(body)) for _ in range(max(inside, 0)))

        planned.header_at = self._put((header, 0))
        sent = [header]
        for position, item in enumerate(body):
            self._bubbles(sum(1 for slot in slots if slot == position))
            index = self._put(item)
            sent.append(item[0])
            if word_kind(*item) == "jet":
                planned.jets.append((index, item[0]))
        self._bubbles(sum(1 for slot in slots if slot == len(body)))
        received = min(len(planned.jets), RECEIVED_MAX)

        if fault == "missing_trailer_header":
            planned.reason = "header"
            planned.flags |= FLAG_MISSING
        elif fault == "missing_trailer_timeout":
            planned.reason = "timeout"
            planned.flags |= FLAG_MISSING
            planned.variant = rng.choice(("plain", "word_at_timeout", "header_at_timeout"))
        else:
            count, crc = received, crc_of(sent)
            if fault == "truncated":
                count = min(len(intended), RECEIVED_MAX)
                planned.variant = rng.choice(("crc_of_sent", "crc_of_intended"))
                if planned.variant == "crc_of_intended":
                    crc = crc_of([header] + [word for word, _ in intended])
                    planned.flags |= FLAG_CRC
                planned.flags |= FLAG_LENGTH
            elif fault == "bad_crc":
                planned.variant = rng.choice(("crc_field", "payload_bit"))
                if planned.variant == "crc_field":
                    crc ^= rng.randrange(1, 1 << 32)
                else:
                    # a jet field bit flipped in transit after the CRC was made
                    slot = rng.randrange(len(planned.jets))
                    index, word = planned.jets[slot]
                    word ^= 1 << rng.randrange(45)
                    self.items[index] = (word, 0)
                    planned.jets[slot] = (index, word)
                planned.flags |= FLAG_CRC
            planned.close_at = self._put((trailer_word(count, crc), 1))
            planned.reason = "trailer"

        if fault == "stray_outside":
            for _ in range(rng.randint(1, 3)):
                kind = rng.choice(OUTSIDE_KINDS)
                self.variants[kind] = self.variants.get(kind, 0) + 1
                self._put(bad_word(rng, kind))
                planned.strays += 1
                self._bubbles(rng.choice((0, 0, 1, 2)))
        if planned.variant:
            key = f"{fault}/{planned.variant}"
            self.variants[key] = self.variants.get(key, 0) + 1
        self.events.append(planned)
        return planned

    def build(self, count, fault_every=10):
        """Adds count events, count // fault_every of them corrupted, never the last one."""
        rng = self.rng
        faulty = rng.sample(range(count - 1), count // fault_every)
        classes = []
        while len(classes) < len(faulty):
            batch = list(FAULT_CLASSES)
            rng.shuffle(batch)
            classes += batch
        plan = dict(zip(faulty, classes))
        previous = None
        for n in range(count):
            previous = self.event(plan.get(n), previous)
        self._gap(previous)
        return self.events

    # EXPECTATIONS
    def closures(self, start):
        closures = []
        for planned in self.events:
            label = planned.fault or "clean"
            if planned.variant:
                label += f"/{planned.variant}"
            jets = [(start + index, word) for index, word in planned.jets]
            closures.append(closure_of(start + planned.header_at, planned.header, start + planned.close_at,
                                       planned.flags, jets, self.config, self.tables, label=label))
        return closures

    def counts(self, start):
        counts = counts_of(self.closures(start))
        counts[STRAY] += sum(planned.strays for planned in self.events)
        return counts

    def own_items(self, planned):
        """The items of one event from its header to its closing edge."""
        return self.items[planned.header_at:planned.close_at + 1]


def isolated_outputs(items, tables, config, pileup, residual):
    """Jet-stream and summary data of one event run alone through a fresh model."""
    engine = Engine(tables, Config(**{name: getattr(config, name) for name, _, _ in Config.FIELDS}),
                    pileup=pileup, residual=residual)
    out = engine.run(items)
    return [beat[1] for beat in out.jets], [beat[1] for beat in out.summaries]
