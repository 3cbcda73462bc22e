from rjec_model import Config, event_words, header_word, jet_word

SPECIAL_PT = (0, 1, 2, 0xFFFE, 0xFFFF)
SLOT = 72


def random_jet(rng, tables=None):
    """A jet (pt, eta, phi, area, quality) with its fields often at their limits."""
    draw = rng.random()
    if draw < 0.08:
        pt = rng.choice(SPECIAL_PT)
    elif draw < 0.7:
        pt = min(0xFFFE, int(2 ** rng.uniform(0, 16)))
    else:
        pt = rng.randrange(0x10000)
    draw = rng.random()
    if draw < 0.06:
        eta = rng.choice((-1024, 1023))
    elif draw < 0.15 and tables is not None:
        eta = max(-1024, min(1023, rng.choice(tables.edges) + rng.choice((-1, 0, 0, 1))))
    else:
        eta = rng.randint(-1024, 1023)
    phi = rng.choice((0, 255, 256, 511, 512, 767, 768, 1023)) if rng.random() < 0.1 else rng.randrange(1024)
    area = rng.choice((0, 255)) if rng.random() < 0.05 else rng.randrange(256)
    return pt, eta, phi, area, rng.randrange(256)


def random_config(rng):
    return Config(ht_pt_min=rng.choice((0, rng.randrange(400), rng.randrange(0x10000))),
                  ht_eta_max=rng.choice((1024, 0x7FF, rng.randrange(1024))),
                  mht_pt_min=rng.choice((0, rng.randrange(400))),
                  mht_eta_max=rng.choice((1024, rng.randrange(1024))),
                  rho_limit=rng.choice((1024, 0xFFF, rng.randrange(200, 0x1000))),
                  event_timeout=rng.choice((0, 80, 160, 255)))


def slot_items(words, rng, idle=6, before=None):
    """One event slot: the words in order with idle cycles placed among them.

    before gives, for each idle cycle, the index of the word that it precedes. Without it the idle
    cycles are placed at random."""
    items = [(data, last) for data, last in words]
    if before is None:
        before = [rng.randrange(len(items) + 1) for _ in range(idle)]
    for index in sorted(before, reverse=True):
        items.insert(index, None)
    return items


class EventSource:
    """Numbers events and draws their header fields."""

    def __init__(self, rng, tables=None):
        self.rng = rng
        self.tables = tables
        self.number = 0

    def header(self):
        rng = self.rng
        self.number += 1
        rho = rng.choice((0, 0xFFF, rng.randrange(0x1000))) if rng.random() < 0.1 else rng.randrange(600)
        return rng.randrange(0x1000), self.number & 0xFFFFFF, rho, rng.randrange(256)

    def jets(self, count):
        return [random_jet(self.rng, self.tables) for _ in range(count)]

    def event(self, count=None, **trailer):
        if count is None:
            count = self.rng.choice((0, 1, 64, self.rng.randint(0, 64), self.rng.randint(0, 64)))
        return event_words(*self.header(), self.jets(count), **trailer)

    def faulty_event(self):
        """An event with one fault drawn from the classes the framer checks."""
        rng = self.rng
        fault = rng.choice(("crc", "count", "missing_trailer", "over_length", "malformed", "stray_inside"))
        count = rng.randint(0, 64)
        if fault == "crc":
            words = self.event(count)
            data, last = words[-1]
            words[-1] = (data ^ (1 << rng.randrange(32)), last)
        elif fault == "count":
            words = self.event(count, jet_count=(count + rng.randint(1, 127)) % 128)
        elif fault == "missing_trailer":
            words = self.event(count)[:-1]
        elif fault == "over_length":
            words = self.event(rng.randint(65, 70))
        elif fault == "malformed":
            words = self.event(max(count, 1))
            index = rng.randrange(1, len(words) - 1) if len(words) > 2 else 1
            data, last = words[index]
            words[index] = (data | (1 << rng.randrange(53, 62)), last)
        else:
            words = self.event(count)
            index = rng.randrange(1, len(words))
            words.insert(index, (rng.choice((0, rng.getrandbits(62))), 0))
        return fault, words


def stray_words(rng):
    """Words outside an event: every one is dropped and counted."""
    choices = [(jet_word(*random_jet(rng)), 0), (rng.getrandbits(62), 0),
               ((3 << 62) | rng.getrandbits(32), 1), (header_word(1, 2, 3, 4) | (1 << 60), 0),
               (header_word(1, 2, 3, 4), 1)]
    return [rng.choice(choices) for _ in range(rng.randint(1, 3))]


def pauses(rng, rate):
    while True:
        if rng.random() < 0.003:
            for _ in range(rng.randint(5, 40)):
                yield True
        yield rng.random() < rate

