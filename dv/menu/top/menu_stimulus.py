from menu.model.kinematics import (COND_PAIR_LSB, COND_SUM_LSB, JET, NUM_ALGOS, NUM_CONDS, NUM_CUTS,
                                   NUM_PAIR_CONDS, NUM_SUM_CONDS, PT_SATURATED, RESERVED, SUMS, TAU,
                                   Algo, Cut, Menu, Object, PairCond, SumCond, algo_fires,
                                   conditions, multiplicity, pair_condition, sum_passes)
from menu.model.reference import LATENCY, REG, TIMEOUT_AGE
from menu.model.words import (MASK64, classify, crc32_words, decode_object, decode_sums,
                              event_words, header_word, jet_word, object_class, object_word,
                              sums_word, tau_word, trailer_word)

__all__ = ["EventSource", "spread", "slot_items", "random_menu", "menu_writes", "run_mode_writes",
           "FAULTS", "corrupt", "stray_word", "malformed_object", "kept_objects", "LATENCY", "REG",
           "TIMEOUT_AGE", "SLOT", "MAX_JETS", "MAX_TAUS", "MAX_WORDS", "Menu", "Cut", "SumCond",
           "PairCond", "Algo", "JET", "TAU", "SUMS", "RESERVED", "PT_SATURATED", "COND_SUM_LSB",
           "COND_PAIR_LSB", "NUM_ALGOS", "NUM_CONDS", "NUM_CUTS", "MASK64", "classify",
           "crc32_words", "event_words", "header_word", "jet_word", "tau_word", "sums_word",
           "object_word", "trailer_word", "ALWAYS_CUT", "always_firing", "expected_passes"]

SLOT = TIMEOUT_AGE + 1                # edges from a header to the last legal trailer, both in
MAX_JETS = 12
MAX_TAUS = 8
MAX_WORDS = 64
SUM_MIN, SUM_MAX = -(1 << 19), (1 << 19) - 1


class EventSource:
    """Numbers events and draws their objects and sums."""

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

    # OBJECT FIELDS
    def pt(self, scale=None):
        rng = self.rng
        draw = rng.random()
        if draw < 0.03:
            return PT_SATURATED
        if draw < 0.05:
            return rng.choice((0, 1, 0xFFFE))
        scale = scale or rng.choice((40, 160, 600, 4000))
        return min(int(rng.expovariate(1 / scale)), 0xFFFE)

    def position(self, centre=None):
        """eta and phi, near the event's centre for about half of the objects, so that pair
        windows are both met and missed."""
        rng = self.rng
        if centre is not None and rng.random() < 0.5:
            eta = max(-1024, min(1023, centre[0] + rng.randint(-80, 80)))
            return eta, (centre[1] + rng.randint(-80, 80)) % 1024
        if rng.random() < 0.06:
            return rng.choice((-1024, 1023, 0, -1)), rng.choice((0, 1023, 512, 511, 256))
        return rng.randint(-1024, 1023), rng.randrange(1024)

    def quality(self):
        rng = self.rng
        return rng.choice((0, 0xFF, 0x01, 0x80, 0x0F, rng.getrandbits(8), rng.getrandbits(8)))

    def object(self, object_type, centre=None, scale=None, **fields):
        eta, phi = self.position(centre)
        values = {"pt": self.pt(scale), "eta": eta, "phi": phi, "quality": self.quality(),
                  "area": self.rng.getrandbits(8)}
        values.update(fields)
        return object_word(object_type, **values)

    def sums(self):
        rng = self.rng
        scale = rng.choice((200, 4000, 1 << 18))
        draw = rng.random()
        if draw < 0.05:
            return sums_word(rng.choice((0, (1 << 20) - 1)), rng.choice((SUM_MIN, SUM_MAX, 0)),
                             rng.choice((SUM_MIN, SUM_MAX, -1)))
        return sums_word(min(int(rng.expovariate(1 / scale)), (1 << 20) - 1),
                         max(SUM_MIN, min(SUM_MAX, int(rng.gauss(0, scale)))),
                         max(SUM_MIN, min(SUM_MAX, int(rng.gauss(0, scale)))))

    def centre(self):
        return self.rng.randint(-900, 900), self.rng.randrange(1024)

    def body(self, jets=None, taus=None, sums=None):
        """Object words of one event in random order: jets and taus interleaved, and the sums
        word anywhere among them."""
        rng = self.rng
        jets = rng.randint(0, MAX_JETS) if jets is None else jets
        taus = rng.randint(0, MAX_TAUS) if taus is None else taus
        sums = rng.random() < 0.8 if sums is None else sums
        centre = self.centre()
        scale = rng.choice((None, 40, 400))
        types = [JET] * jets + [TAU] * taus
        rng.shuffle(types)
        words = [self.object(object_type, centre, scale) for object_type in types]
        for _ in range(int(sums)):
            words.insert(rng.randrange(len(words) + 1), self.sums())
        return words

    def event(self, jets=None, taus=None, sums=None, head=None, **options):
        """Header and object words, without the trailer."""
        return [self.head(**options) if head is None else head] + self.body(jets, taus, sums)

    def complete(self, jets=None, taus=None, sums=None, **options):
        """(tdata, tlast) of a clean event with its trailer."""
        words = self.event(jets, taus, sums, **options)
        return event_words(words[0], words[1:])

    def full(self, **options):
        """A clean event of 12 jets, 8 taus and a sums word: 23 words."""
        return self.complete(MAX_JETS, MAX_TAUS, True, **options)


def kept_objects(words):
    """Objects and sums that a clean event's words give, for tuning a menu."""
    objects, sums = [], (0, 0, 0)
    for word in words:
        if classify(word, 0) != "object":
            continue
        name = object_class(word)
        if name == "sums":
            fields = decode_sums(word)
            sums = (fields["ht"], fields["mhtx"], fields["mhty"])
        elif name in ("jet", "tau"):
            fields = decode_object(word)
            objects.append(Object(fields["object_type"], fields["pt"], fields["eta"],
                                  fields["phi"], fields["quality"], 0, len(objects)))
    return objects, sums


# PLACEMENT

def spread(words, rng, length, header="random"):
    """One item per edge over length edges: the words in order with idle edges among them.

    header "first" puts the header on the first edge, "last" puts every idle edge before it, and
    "random" places the idle edges anywhere."""
    idle = length - len(words)
    if idle < 0:
        raise ValueError(f"{len(words)} words do not fit {length} edges")
    if header == "last":
        return [None] * idle + list(words)
    skip = 1 if header == "first" else 0
    chosen = sorted(rng.sample(range(skip, length), len(words) - skip))
    items = [None] * length
    if skip:
        items[0] = words[0]
    for position, word in zip(chosen, words[skip:]):
        items[position] = word
    return items


def slot_items(words, rng, slot=None, header=None):
    """An event spread over a slot of edges, with its trailer no later than age 72."""
    slot = rng.randint(len(words), SLOT) if slot is None else slot
    header = header or rng.choice(["first", "last", "random", "random"])
    items = spread(words, rng, slot, header)
    first = next(k for k, item in enumerate(items) if item is not None)
    last = max(k for k, item in enumerate(items) if item is not None)
    if last - first > TIMEOUT_AGE:
        raise ValueError("trailer past the timeout")
    return items


# MENUS

def random_cut(rng):
    draw = rng.random()
    if draw < 0.6:
        mask = value = 0
    elif draw < 0.92:
        mask = 0
        for _ in range(rng.randint(1, 3)):
            mask |= 1 << rng.randrange(8)
        value = mask & rng.getrandbits(8)
    else:
        # A value bit outside the mask, so the cut never passes
        mask = rng.getrandbits(8) & 0x7F
        value = (mask & rng.getrandbits(8)) | 0x80
    return Cut(object_type=JET if rng.random() < 0.6 else TAU,
               pt_min=rng.choice((0, rng.randint(0, 60), rng.randint(0, 300), rng.randint(0, 3000),
                                  0xFFFF, 0xFFFE)),
               eta_max=rng.choice((2047, 1024, 1023, rng.randint(0, 1024), rng.randint(0, 300), 0)),
               quality_mask=mask, quality_value=value,
               multiplicity=rng.choice((0, 1, 1, 1, 2, 2, 3, 4, 8, 12, 20, 21, 31)))


def random_pair(rng):
    deta_min = rng.choice((0, 0, rng.randint(0, 200)))
    dphi_min = rng.choice((0, 0, rng.randint(0, 150)))
    dr2_min = rng.choice((0, 0, rng.randint(0, 8000)))
    mass_min = rng.choice((0, 0, rng.randint(0, 4000), rng.randint(0, 400000)))
    cut_a = rng.randrange(NUM_CUTS)
    return PairCond(cut_a=cut_a, cut_b=cut_a if rng.random() < 0.15 else rng.randrange(NUM_CUTS),
                    deta=rng.random() < 0.4, dphi=rng.random() < 0.4,
                    distance=rng.random() < 0.4, mass=rng.random() < 0.4,
                    deta_min=deta_min,
                    deta_max=rng.choice((4095, 2047, deta_min + rng.randint(0, 400), rng.randint(0, 100))),
                    dphi_min=dphi_min,
                    dphi_max=rng.choice((1023, 512, dphi_min + rng.randint(0, 300), rng.randint(0, 100))),
                    dr2_min=dr2_min,
                    dr2_max=rng.choice((131071, 65536, dr2_min + rng.randint(0, 40000),
                                        rng.randint(0, 3000))),
                    mass_min=mass_min,
                    mass_max=rng.choice((0xFFFFFFFF, 0xFFFFFFFE, mass_min + rng.randint(0, 10**6),
                                         rng.randint(0, 20000))))


def random_sum(rng):
    return SumCond(rng.random() < 0.5, rng.choice((0, rng.randint(0, 500), rng.randint(0, 20000),
                                                   rng.randint(0, 1 << 19), 0xFFFFF)))


def random_algo(rng):
    draw = rng.random()
    if draw < 0.04:
        return Algo(0, 0, rng.choice((0, 1, 2)))
    true_mask = 0
    for _ in range(rng.choice((1, 1, 2, 2, 3))):
        true_mask |= 1 << rng.randrange(NUM_CONDS)
    false_mask = 1 << rng.randrange(NUM_CONDS) if rng.random() < 0.35 else 0
    if draw < 0.08:
        false_mask |= true_mask & -true_mask
    return Algo(true_mask, false_mask, random_prescale(rng))


def random_prescale(rng):
    return rng.choice((0, 1, 1, 1, 2, 2, 3, 7, rng.randint(4, 12), rng.randint(100, 0xFFFFFF)))


def _tuned(rng, draw, share, tries):
    """Redraws a part of the menu until its condition is true on some sampled events and false
    on others. A few parts keep their first draw, so that conditions that are always or never
    true still occur."""
    part = draw()
    if rng.random() < 0.15:
        return part, share(part)
    for _ in range(tries):
        value = share(part)
        if 0.05 < value < 0.95:
            break
        part = draw()
    return part, share(part)


def random_menu(rng, source, tries=8, sample=100):
    """A menu whose conditions and algorithms are true on some events of the source and false
    on others, as far as a few redraws get. The FINAL_MASK takes most algorithms and the
    VETO_MASK one or two of the rarely firing ones."""
    events = [kept_objects(source.body()) for _ in range(sample)]
    menu = Menu()

    def mean(test):
        return sum(test(objects, sums) for objects, sums in events) / sample

    for k in range(NUM_CUTS):
        menu.cuts[k], _ = _tuned(rng, lambda: random_cut(rng),
                                 lambda cut: mean(lambda objects, sums: multiplicity(cut, objects)),
                                 tries)
    for s in range(NUM_SUM_CONDS):
        menu.sums[s], _ = _tuned(rng, lambda: random_sum(rng),
                                 lambda cond: mean(lambda objects, sums: sum_passes(cond, *sums)),
                                 tries)
    for p in range(NUM_PAIR_CONDS):
        menu.pairs[p], _ = _tuned(
            rng, lambda: random_pair(rng),
            lambda cond: mean(lambda objects, sums: pair_condition(cond, objects, menu.cuts)), tries)

    bits = [conditions(menu, objects, *sums) for objects, sums in events]
    rates = []
    for a in range(NUM_ALGOS):
        menu.algos[a], rate = _tuned(rng, lambda: random_algo(rng),
                                     lambda algo: sum(algo_fires(algo, b) for b in bits) / sample,
                                     tries)
        rates.append(rate)

    rare = [a for a in range(NUM_ALGOS) if rates[a] < 0.3]
    menu.final_mask = rng.getrandbits(32) | rng.getrandbits(32)
    for a in rng.sample(rare, min(len(rare), rng.choice((0, 1, 2)))):
        menu.veto_mask |= 1 << a
    return menu


def menu_writes(menu):
    """(address, value) of every configuration register of a menu."""
    return menu.to_registers()


def run_mode_writes(menu):
    return menu_writes(menu) + [(REG["CONTROL"], 1)]


# FAULTS
FAULTS = ("stray_inside", "malformed_object", "word_65", "jet_13", "tau_9", "sums_2", "length",
          "crc", "missing_by_header", "missing_by_timeout")


def stray_word(rng):
    """(tdata, tlast) of a word that is malformed for framing."""
    choice = rng.randrange(7)
    if choice == 0:
        return (rng.getrandbits(62), rng.randrange(2))
    if choice == 1:
        return (header_word(rng.randrange(0x1000), rng.randrange(1 << 24)) | 1 << rng.randrange(56, 62), 0)
    if choice == 2:
        return (trailer_word(rng.randrange(128), rng.getrandbits(32)) | 1 << rng.randrange(39, 62), 1)
    if choice == 3:
        return (jet_word(rng.randrange(0x10000), 0, rng.randrange(1024)), 1)
    if choice == 4:
        return (header_word(rng.randrange(0x1000), rng.randrange(1 << 24)), 1)
    if choice == 5:
        return (trailer_word(rng.randrange(128), rng.getrandbits(32)), 0)
    return (sums_word(1, 2, 3), 1)


def malformed_object(rng):
    """An object word that frames well but is dropped as a malformed object: type 11, or a jet or
    tau with reserved bits set."""
    if rng.random() < 0.5:
        return object_word(RESERVED, rng.randrange(0x10000), rng.randint(-1024, 1023),
                           rng.randrange(1024), rng.getrandbits(8), rng.getrandbits(8),
                           rng.getrandbits(7))
    return object_word(rng.choice((JET, TAU)), rng.randrange(0x10000), rng.randint(-1024, 1023),
                       rng.randrange(1024), rng.getrandbits(8), rng.getrandbits(8),
                       rng.randint(1, 0x7F))


def _insert(rng, body, words):
    for word in words:
        body.insert(rng.randrange(len(body) + 1), word)
    return body


def corrupt(source, fault):
    """(tdata, tlast) words of an event with one fault and the counters it must move.

    A "missing_by_header" event has no trailer, so the next header must close it. A
    "missing_by_timeout" event has no trailer either and needs 72 edges before the next header."""
    rng = source.rng
    head = source.head()
    if fault in ("missing_by_header", "missing_by_timeout"):
        body = source.body()
        return [(head, 0)] + [(word, 0) for word in body], {"missing_trailer": 1}
    if fault == "stray_inside":
        body = source.body(rng.randint(0, 6), rng.randint(0, 4))
        strays = [stray_word(rng) for _ in range(rng.randint(1, 3))]
        return event_words(head, _insert(rng, body, strays)), {"stray": len(strays)}
    if fault == "malformed_object":
        body = source.body(rng.randint(0, 6), rng.randint(0, 4))
        bad = [malformed_object(rng) for _ in range(rng.randint(1, 3))]
        return event_words(head, _insert(rng, body, bad)), {"stray": len(bad)}
    if fault == "word_65":
        # 64 received words, then a jet that would otherwise be kept
        body = source.body(rng.randint(0, 10), rng.randint(0, 7))
        padding = MAX_WORDS - len(body)
        body = _insert(rng, body, [malformed_object(rng) for _ in range(padding)])
        body.append(source.object(JET))
        return event_words(head, body), {"stray": padding, "over_length": 1}
    if fault == "jet_13":
        body = source.body(MAX_JETS + rng.randint(1, 3), rng.randint(0, MAX_TAUS))
        return event_words(head, body), {"over_length": 1}
    if fault == "tau_9":
        body = source.body(rng.randint(0, MAX_JETS), MAX_TAUS + rng.randint(1, 3))
        return event_words(head, body), {"over_length": 1}
    if fault == "sums_2":
        body = source.body(rng.randint(0, 8), rng.randint(0, 6), True)
        body = _insert(rng, body, [source.sums() for _ in range(rng.randint(1, 2))])
        return event_words(head, body), {"over_length": 1}
    if fault == "length":
        body = source.body()
        count = rng.choice((len(body) - 1, len(body) + 1, len(body) + 5, 127))
        return event_words(head, body, count=count if count >= 0 else 1), {"length": 1}
    if fault == "crc":
        body = source.body()
        good = crc32_words([head, *body])
        return event_words(head, body, crc=good ^ 1 << rng.randrange(32)), {"crc": 1}
    raise ValueError(f"no fault {fault}")


# PRESCALE PATTERNS
ALWAYS_CUT = NUM_CUTS - 1


def always_firing(menu, prescales, first=0):
    """Algorithms first to first + n - 1 fire on every run-mode event and get the n prescales.
    Cut 15 becomes a multiplicity condition with N = 0, which is true for every event."""
    menu.cuts[ALWAYS_CUT] = Cut(object_type=JET, pt_min=0, eta_max=2047, multiplicity=0)
    for offset, prescale in enumerate(prescales):
        menu.algos[first + offset] = Algo(1 << ALWAYS_CUT, 0, prescale)
    return menu


def expected_passes(records, prescale):
    """Passed bits of an algorithm that fires on every run-mode event, from the records' restart
    and evaluated bits in record order, which is also the order of the prescale stages."""
    count, passes = 0, []
    for fields in records:
        if fields["restart"]:
            count = 0
        passed = 0
        if fields["evaluated"] and prescale:
            count += 1
            if count >= prescale:
                passed, count = 1, 0
        passes.append(passed)
    return passes
