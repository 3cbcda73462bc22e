from tag.model.forest import (LEAVES_PER_TREE, NODES_PER_TREE, NUM_TREES, NUM_WORKING_POINTS, Forest,
                              leaf_address, leaf_register, node_address, node_register)
from tag.model.reference import LATENCY, REG, TIMEOUT_AGE
from tag.model.words import (FEATURE_MAX, FEATURE_MIN, KIND_FEATURE, KIND_HEADER, KIND_TRAILER,
                             MASK64, classify, crc32_words, describe, event_words, feature_word,
                             header_word, jet_words, kind_of, trailer_word)

__all__ = ["EventSource", "jets_of", "spread", "slot_items", "forest_writes", "run_mode_writes",
           "FAULTS", "corrupt", "stray_word", "LATENCY", "REG", "TIMEOUT_AGE", "SLOT", "Forest",
           "describe", "kind_of", "KIND_FEATURE", "KIND_HEADER", "KIND_TRAILER", "classify",
           "crc32_words", "event_words", "feature_word", "header_word", "jet_words",
           "trailer_word", "MASK64"]

SLOT = TIMEOUT_AGE + 1                # edges from a header to the last legal trailer, both in


class EventSource:
    """Numbers events and draws jet features."""

    def __init__(self, rng, number=0):
        self.rng = rng
        self.number = number

    def head(self, bx=None, number=None):
        rng = self.rng
        if number is None:
            self.number = (self.number + 1) & 0xFFFFFF
            number = self.number
        return header_word(rng.randrange(0x1000) if bx is None else bx, number,
                           rng.randrange(0x1000), rng.randrange(0x100))

    def features(self, spread=None):
        rng = self.rng
        spread = spread or rng.choice([64, 1024, 1 << 14])
        values = []
        for _ in range(16):
            value = rng.randint(-spread, spread)
            if rng.random() < 0.02:
                value = rng.choice([FEATURE_MIN, FEATURE_MAX, 0, -1])
            values.append(max(FEATURE_MIN, min(FEATURE_MAX, value)))
        return values

    def event(self, jets=None, bx=None, number=None, head=None):
        """Header and the feature words of whole jets, without the trailer."""
        count = self.rng.randint(0, 16) if jets is None else jets
        words = [self.head(bx, number) if head is None else head]
        for _ in range(count):
            words += jet_words(self.features())
        return words

    def complete(self, jets=None, **options):
        """(tdata, tlast) of a clean event with its trailer."""
        words = self.event(jets, **options)
        return event_words(words[0], words[1:])


def jets_of(words):
    """Feature words of an event grouped per jet, for messages."""
    return [words[k:k + 4] for k in range(1, len(words) - 1, 4)]


def spread(words, rng, length, header="random"):
    """One item per edge over length edges: the words in order with idle edges among them.

    header "first" puts the header on the first edge, "last" puts every idle edge before it, and
    "random" places the idle edges anywhere, inside jets too."""
    idle = length - len(words)
    if idle < 0:
        raise ValueError(f"{len(words)} words do not fit {length} edges")
    if header == "last":
        return [None] * idle + list(words)
    positions = range(1 if header == "first" else 0, length)
    chosen = sorted(rng.sample(positions, len(words) - (1 if header == "first" else 0)))
    items = [None] * length
    if header == "first":
        items[0] = words[0]
        for position, word in zip(chosen, words[1:]):
            items[position] = word
    else:
        for position, word in zip(chosen, words):
            items[position] = word
    return items


def slot_items(words, rng, slot=SLOT, header=None):
    """A complete event spread over a slot of edges whose trailer stays within age 72."""
    header = header or rng.choice(["first", "last", "random", "random"])
    items = spread(words, rng, slot, header)
    first = next(k for k, item in enumerate(items) if item is not None)
    last = max(k for k, item in enumerate(items) if item is not None)
    if last - first > TIMEOUT_AGE:
        raise ValueError("trailer past the timeout")
    return items


# CONFIGURATION

def forest_writes(forest):
    """(address, value) of every node and leaf, BIAS and the working points."""
    writes = [(node_address(t, n), node_register(*forest.nodes[t][n]))
              for t in range(NUM_TREES) for n in range(NODES_PER_TREE)]
    writes += [(leaf_address(t, j), leaf_register(forest.leaves[t][j]))
               for t in range(NUM_TREES) for j in range(LEAVES_PER_TREE)]
    writes.append((REG["BIAS"], forest.bias & 0x3FFFF))
    writes += [(REG[f"WP{k}"], forest.working_points[k] & 0xFFFFF) for k in range(NUM_WORKING_POINTS)]
    return writes


def run_mode_writes(forest):
    return forest_writes(forest) + [(REG["CONTROL"], 1)]


# FAULTS
FAULTS = ("truncated", "over_length", "crc", "length", "missing_trailer", "stray", "skip",
          "repeat", "order", "trailer_in_jet")


def stray_word(rng):
    """A malformed word: kind 00, reserved bits set, or TLAST on the wrong kind."""
    choice = rng.randrange(5)
    if choice == 0:
        return (rng.getrandbits(62), rng.randrange(2))
    if choice == 1:
        return (header_word(rng.randrange(0x1000), rng.randrange(1 << 24)) | 1 << rng.randrange(56, 62), 0)
    if choice == 2:
        return (trailer_word(rng.randrange(128), rng.getrandbits(32)) | 1 << rng.randrange(39, 62), 1)
    if choice == 3:
        return (feature_word(rng.randrange(4), [0, 1, 2, 3]) | rng.getrandbits(60), 1)
    return (trailer_word(rng.randrange(128), rng.getrandbits(32)), 0)


def corrupt(source, fault, jets=None):
    """(tdata, tlast) words of an event with one fault and the counters it must move.

    A "truncated" event has no trailer, so the next header must close it. A "missing_trailer"
    event has no trailer either and needs 72 edges before the next header."""
    rng = source.rng
    jets = rng.randint(2, 15) if jets is None else jets
    words = source.event(16 if fault == "over_length" else jets)
    head, body = words[0], words[1:]
    if fault in ("truncated", "missing_trailer"):
        cut = rng.randrange(len(body) + 1)
        return [(w, 0) for w in [head] + body[:cut]], {"missing_trailer": 1}
    if fault == "over_length":
        body += [feature_word(rng.randrange(4), source.features()[:4])
                 for _ in range(rng.randint(1, 4))]
        return event_words(head, body), {"over_length": 1}
    if fault == "crc":
        good = event_words(head, body)
        bad_crc = good[-1][0] & 0xFFFFFFFF ^ (1 << rng.randrange(32))
        return event_words(head, body, crc=bad_crc), {"crc": 1}
    if fault == "length":
        count = len(body) + rng.choice([-1, 1, 5])
        return event_words(head, body, count=count if count >= 0 else 1), {"length": 1}
    if fault == "stray":
        items = [(w, 0) for w in body]
        for _ in range(rng.randint(1, 3)):
            items.insert(rng.randrange(len(items) + 1), stray_word(rng))
        return event_words(head, items), {"stray": sum(1 for word, last in items
                                                       if classify(word, last) is None)}
    if fault == "skip":
        k = 4 * rng.randrange(jets) + rng.randint(1, 3)
        del body[k]
    elif fault == "repeat":
        k = 4 * rng.randrange(jets) + rng.randint(0, 2)
        body.insert(k + 1, body[k])
    elif fault == "order":
        k = 4 * rng.randrange(jets) + rng.randint(0, 2)
        body[k], body[k + 1] = body[k + 1], body[k]
    elif fault == "trailer_in_jet":
        cut = 4 * rng.randrange(jets) + rng.randint(1, 3)
        body = body[:cut]
    else:
        raise ValueError(f"no fault {fault}")
    return event_words(head, body), {"broken_jet": 1}
