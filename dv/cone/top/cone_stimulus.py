import zlib

SLOT = 72
MASK64 = (1 << 64) - 1

KIND_CANDIDATE = 0b01
KIND_HEADER = 0b10
KIND_TRAILER = 0b11

CHARGED_HADRON, ELECTRON, MUON, PHOTON, NEUTRAL_HADRON = range(5)


# FIELD LAYOUTS
class Layout:
    """Named bit fields of a 64-bit word, (name, high, low, signed)."""

    def __init__(self, kind, *fields):
        self.kind = kind
        self.fields = fields

    def pack(self, **values):
        word = self.kind << 62
        for name, high, low, _ in self.fields:
            width = high - low + 1
            value = values.get(name, 0)
            if not -(1 << width) <= value < (1 << width):
                raise ValueError(f"{name}={value} does not fit in {width} bits")
            word |= (value & ((1 << width) - 1)) << low
        return word

    def unpack(self, word):
        values = {"kind": word >> 62}
        for name, high, low, is_signed in self.fields:
            width = high - low + 1
            value = (word >> low) & ((1 << width) - 1)
            if is_signed and value >> (width - 1):
                value -= 1 << width
            values[name] = value
        return values


HEADER = Layout(KIND_HEADER, ("reserved", 61, 56, False), ("bx", 55, 44, False),
                ("number", 43, 20, False), ("rho", 19, 8, False), ("vertices", 7, 0, False))
CANDIDATE = Layout(KIND_CANDIDATE, ("reserved", 61, 58, False), ("weight", 57, 50, False),
                   ("z0", 49, 40, True), ("pid", 39, 37, False), ("phi", 36, 27, False),
                   ("eta", 26, 16, True), ("pt", 15, 0, False))
TRAILER = Layout(KIND_TRAILER, ("reserved", 61, 39, False), ("count", 38, 32, False),
                 ("crc", 31, 0, False))
JET = Layout(KIND_CANDIDATE, ("zero", 61, 53, False), ("saturated", 52, 52, False),
             ("members", 51, 45, False), ("area", 44, 37, False), ("phi", 36, 27, False),
             ("eta", 26, 16, True), ("pt", 15, 0, False))
TAU = Layout(KIND_CANDIDATE, ("saturated", 61, 61, False), ("neutral", 60, 57, False),
             ("charged", 56, 53, False), ("isolation", 52, 37, False), ("phi", 36, 27, False),
             ("eta", 26, 16, True), ("pt", 15, 0, False))
TAU_END = Layout(KIND_TRAILER, ("overrun", 61, 61, False), ("crc_flag", 60, 60, False),
                 ("length_flag", 59, 59, False), ("over_length", 58, 58, False),
                 ("bx", 57, 46, False), ("number", 45, 22, False), ("received", 21, 15, False),
                 ("jets", 14, 10, False), ("taus", 9, 6, False), ("zero", 5, 0, False))


def crc32(words):
    return zlib.crc32(b"".join((word & MASK64).to_bytes(8, "little") for word in words))


# DECODING FOR MESSAGES
def describe_jet_stream(word):
    kind = word >> 62
    layout = {KIND_HEADER: HEADER, KIND_CANDIDATE: JET, KIND_TRAILER: TRAILER}.get(kind)
    if layout is None:
        return {"kind": kind, "raw": f"0x{word:016x}"}
    return layout.unpack(word)


def describe_tau_stream(word):
    kind = word >> 62
    layout = {KIND_CANDIDATE: TAU, KIND_TRAILER: TAU_END}.get(kind)
    if layout is None:
        return {"kind": kind, "raw": f"0x{word:016x}"}
    return layout.unpack(word)


# WORD BUILDERS
def header(bx=0, number=0, rho=0, vertices=0):
    return HEADER.pack(bx=bx, number=number, rho=rho, vertices=vertices)


def candidate(pt, eta=0, phi=0, pid=CHARGED_HADRON, weight=0, z0=0):
    return CANDIDATE.pack(pt=pt, eta=eta, phi=phi % 1024, pid=pid, weight=weight, z0=z0)


def trailer(count, crc):
    return TRAILER.pack(count=count & 0x7F, crc=crc)


def event_words(head, candidates, count=None, crc=None, extra=()):
    """Header, candidates and trailer as (tdata, tlast) items.

    extra holds (position, tdata, tlast) words put among the candidates (stray words inside the
    event), which the trailer's CRC covers. count and crc replace the trailer's own values."""
    body = [(word, 0) for word in candidates]
    for position, word, last in sorted(extra, key=lambda item: item[0], reverse=True):
        body.insert(position, (word, last))
    covered = [head] + [word for word, _ in body]
    if count is None:
        count = len(candidates)
    if crc is None:
        crc = crc32(covered)
    return [(head, 0)] + body + [(trailer(count, crc), 1)]


# SLOT PLACEMENT
def place(words, rng=None, offset=None):
    """One slot with the words in order and idle cycles (None) among them.

    offset puts the first word at that edge of the slot and the words back to back. Without it
    the idle cycles fall at random."""
    spare = SLOT - len(words)
    if spare < 0:
        raise ValueError(f"{len(words)} words do not fit in a slot")
    if offset is not None:
        if offset > spare:
            raise ValueError(f"offset {offset} leaves no room for {len(words)} words")
        return [None] * offset + list(words) + [None] * (spare - offset)
    items = list(words)
    for index in sorted((rng.randrange(len(words) + 1) for _ in range(spare)), reverse=True):
        items.insert(index, None)
    return items


# RANDOM EVENTS
class EventSource:
    """Numbers events and draws their header fields and candidates."""

    def __init__(self, rng):
        self.rng = rng
        self.number = 0

    def head(self):
        rng = self.rng
        self.number += 1
        return header(bx=rng.randrange(0x1000), number=self.number & 0xFFFFFF,
                      rho=rng.randrange(0x1000), vertices=rng.randrange(256))

    def candidate(self):
        rng = self.rng
        draw = rng.random()
        if draw < 0.05:
            pt = rng.choice((0, 1, 0xFFFE, 0xFFFF))
        elif draw < 0.8:
            pt = int(2 ** rng.uniform(0, 10))
        else:
            pt = rng.randrange(0x10000)
        return candidate(pt, eta=rng.randint(-600, 600), phi=rng.randrange(1024),
                         pid=rng.randrange(5), weight=rng.randrange(256),
                         z0=rng.randint(-512, 511))

    def clustered(self, count, centres=4):
        """Candidates around a few centres, so that jets and taus have several members."""
        rng = self.rng
        points = [(rng.randint(-500, 500), rng.randrange(1024)) for _ in range(centres)]
        words = []
        for _ in range(count):
            eta, phi = rng.choice(points)
            words.append(candidate(int(2 ** rng.uniform(0, 9)),
                                   eta=max(-1024, min(1023, eta + rng.randint(-60, 60))),
                                   phi=(phi + rng.randint(-40, 40)) % 1024, pid=rng.randrange(5)))
        return words

    def event(self, size=None, clustered=True, **trailer_fields):
        if size is None:
            size = self.rng.randint(0, 64)
        candidates = self.clustered(size) if clustered else [self.candidate() for _ in range(size)]
        return event_words(self.head(), candidates, **trailer_fields)


# DISTANCE
def distance2(eta, phi, eta_seed, phi_seed):
    """dR2 of a candidate from a seed in (1/256)^2 units, as the finder computes it."""
    a = min(abs(eta - eta_seed), 256)
    dphi = (phi - phi_seed) % 1024
    m = abs(dphi - 1024 if dphi >= 512 else dphi)
    b = min((25 * m + 8) >> 4, 256)
    return min(a * a + b * b, 131071)


def offsets_at(radius2, limit=3):
    """Up to limit (deta, dphi) offsets whose dR2 is exactly radius2."""
    found = []
    for deta in range(257):
        for dphi in range(513):
            if distance2(deta, dphi, 0, 0) == radius2:
                found.append((deta, dphi))
                break
        if len(found) == limit:
            break
    return found


def nearest_offsets(radius2):
    """Offsets at the largest dR2 below radius2 and at the smallest dR2 from radius2 up."""
    below = above = None
    for deta in range(257):
        for dphi in range(513):
            d2 = distance2(deta, dphi, 0, 0)
            if d2 < radius2 and (below is None or d2 > below[0]):
                below = (d2, deta, dphi)
            if d2 >= radius2 and (above is None or d2 < above[0]):
                above = (d2, deta, dphi)
    return below, above


# SCHEDULES
def idle(count):
    return [None] * count


def slots(events, rng):
    """Every event in a slot of its own, with idle cycles at random."""
    items = []
    for words in events:
        items += place(words, rng)
    return items

