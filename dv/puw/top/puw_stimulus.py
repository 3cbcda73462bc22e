from packing import Layout

# The input is the cone finder's candidate stream, so its word builders are used as they are.
from cone.top.cone_stimulus import (CANDIDATE, CHARGED_HADRON, ELECTRON, HEADER, KIND_CANDIDATE,
                                    KIND_HEADER, KIND_TRAILER, MUON, NEUTRAL_HADRON, PHOTON, SLOT,
                                    TRAILER, candidate, crc32, distance2, event_words, header, idle,
                                    nearest_offsets, offsets_at, place, trailer)  # noqa: F401

LATENCY = 112
DECISION = 84
TIMEOUT_AGE = 72
CHARGED = (CHARGED_HADRON, ELECTRON, MUON)
NEUTRAL = (PHOTON, NEUTRAL_HADRON)
WEIGHT_ONE = 128

VERTEX = Layout(("bx", 12), ("number", 24), ("z", 10), ("bin", 6), ("window", 16),
                ("associated", 7), ("dropped", 7), ("neutrals", 7), ("zero", 3), ("no_vertex", 1),
                ("over_length", 1), ("length", 1), ("crc", 1))


# DECODING FOR MESSAGES
def describe_cand_stream(word):
    layout = {KIND_HEADER: HEADER, KIND_CANDIDATE: CANDIDATE, KIND_TRAILER: TRAILER}.get(word >> 62)
    if layout is None:
        return {"kind": word >> 62, "raw": f"0x{word:016x}"}
    return layout.unpack(word)


def describe_vertex(word):
    return VERTEX.unpack(word, signed=("z",))


def kind_of(word):
    return word >> 62


def pt_of(word):
    return word & 0xFFFF


def weight_of(word):
    return word >> 50 & 0xFF


def pid_of(word):
    return word >> 37 & 7


# VERTEX GEOMETRY
def bin_of(z0):
    return (z0 + 512) >> 4


def bin_centre(index):
    return 16 * index - 504


# RANDOM EVENTS
class PuwEventSource:
    """Numbers events and draws candidates around a primary vertex with pile-up on top."""

    def __init__(self, rng, number=0):
        self.rng = rng
        self.number = number

    def head(self, bx=None):
        rng = self.rng
        self.number += 1
        return header(bx=rng.randrange(0x1000) if bx is None else bx, number=self.number & 0xFFFFFF,
                      rho=rng.randrange(0x1000), vertices=rng.randrange(256))

    def pt(self):
        rng = self.rng
        draw = rng.random()
        if draw < 0.04:
            return rng.choice((0, 1, 0xFFFE, 0xFFFF))
        if draw < 0.85:
            return int(2 ** rng.uniform(0, 9))
        return rng.randrange(0x10000)

    def candidates(self, count, vertex=None, pileup=0.3, neutral=0.35, centres=None):
        """count candidates: charged ones from the vertex or from anywhere (pile-up) and neutrals,
        most of them around a few centres so that annuli hold neighbours."""
        rng = self.rng
        if vertex is None:
            vertex = rng.randint(-480, 480)
        if centres is None:
            centres = [(rng.randint(-900, 900), rng.randrange(1024)) for _ in range(rng.randint(1, 4))]
        words = []
        for _ in range(count):
            if rng.random() < 0.8:
                eta, phi = rng.choice(centres)
                eta = max(-1024, min(1023, eta + rng.randint(-70, 70)))
                phi = phi + rng.randint(-45, 45)
            else:
                eta, phi = rng.randint(-1024, 1023), rng.randrange(1024)
            draw = rng.random()
            if draw < neutral:
                pid, z0 = rng.choice(NEUTRAL), rng.randint(-512, 511)
            elif draw < neutral + pileup:
                pid, z0 = rng.choice(CHARGED), rng.randint(-512, 511)
            else:
                pid, z0 = rng.choice(CHARGED), max(-512, min(511, vertex + rng.randint(-14, 14)))
            words.append(candidate(self.pt(), eta=eta, phi=phi, pid=pid, z0=z0,
                                   weight=rng.randrange(256)))
        return words

    def event(self, size=None, **options):
        if size is None:
            size = self.rng.randint(0, 64)
        trailer_fields = {key: options.pop(key) for key in ("count", "crc", "extra") if key in options}
        return event_words(self.head(), self.candidates(size, **options), **trailer_fields)


# SCHEDULES
def slots(events, rng):
    """Every event in a slot of its own, with idle cycles at random."""
    items = []
    for words in events:
        items += place(words, rng)
    return items


def timeline(entries):
    """Items from (offset, words) entries, each word list starting at its offset."""
    items = []
    for offset, words in entries:
        if offset < len(items):
            raise ValueError(f"words at offset {offset} overlap earlier ones")
        items += [None] * (offset - len(items)) + list(words)
    return items


def spaced(words, last_at):
    """An event's words with idle cycles after the candidates, so that the trailer is at
    position last_at."""
    gap = last_at - (len(words) - 1)
    if gap < 0:
        raise ValueError(f"{len(words)} words do not end at position {last_at}")
    return words[:-1] + idle(gap) + words[-1:]


def items_of(inputs):
    """One (tdata, tlast) or None per edge from the first transfer of model inputs on."""
    by_edge = {edge: (tdata, tlast) for edge, tdata, tlast in inputs.transfers}
    return [by_edge.get(edge) for edge in range(min(by_edge), max(by_edge) + 1)]
