from cone.model.words import (PID_CHARGED_HADRON, PID_ELECTRON, PID_MUON, PID_NEUTRAL_HADRON,
                              PID_PHOTON, event_words)

from .arithmetic import Registers
from .reference import Inputs

TRACKER_EDGE = 614                    # abs(eta) 2.4, where tracks end
BEAM_SPREAD = 90                      # z0 units, 4.5 cm
TRACK_RESOLUTION = 2                  # z0 units, 0.1 cm
PT_SCALE = 4                          # pt counts per GeV
ETA_LIMIT = 1023
SLOT = 73                             # positions 0 to 72 of one event


def _clamp(value, low, high):
    return max(low, min(high, value))


def _pt_counts(gev):
    return _clamp(int(round(gev * PT_SCALE)), 0, 0xFFFF)


def _particle(rng, eta, phi, pt, z, charged_share):
    """One candidate at (eta, phi), charged only inside the tracker."""
    charged = abs(eta) < TRACKER_EDGE and rng.random() < charged_share
    if charged:
        pid = rng.choices((PID_CHARGED_HADRON, PID_ELECTRON, PID_MUON), (0.9, 0.06, 0.04))[0]
        z0 = _clamp(int(round(rng.gauss(z, TRACK_RESOLUTION))), -512, 511)
    else:
        pid = rng.choices((PID_PHOTON, PID_NEUTRAL_HADRON), (0.7, 0.3))[0]
        z0 = 0
    return {"pt": pt, "eta": _clamp(eta, -1024, ETA_LIMIT), "phi": phi % 1024, "pid": pid, "z0": z0}


def random_event(rng, jets=None, pileup=None, candidates=None, bx=None, event_number=None,
                 saturated_share=0.0):
    """One event: a primary vertex with jets and soft pile-up vertices spread along z.

    Returns a dict with the header fields, the candidate dicts in a shuffled order, the true
    primary z and the z of every pile-up vertex. candidates caps the count (64 by default)."""
    limit = 64 if candidates is None else candidates
    primary_z = _clamp(int(round(rng.gauss(0, BEAM_SPREAD))), -480, 480)
    jets = rng.randint(1, 4) if jets is None else jets
    pileup = rng.randint(5, 40) if pileup is None else pileup
    particles = []

    # Primary vertex jets
    jet_budget = max(1, int(limit * rng.uniform(0.3, 0.7)))
    for _ in range(jets):
        eta = int(rng.uniform(-0.95, 0.95) * 1024)
        phi = rng.randrange(1024)
        energy = rng.expovariate(1 / 60) + 15
        count = rng.randint(2, max(2, jet_budget // max(jets, 1)))
        shares = [rng.expovariate(1.0) for _ in range(count)]
        total = sum(shares)
        for share in shares:
            particles.append(_particle(rng, int(round(rng.gauss(eta, 20))),
                                       int(round(rng.gauss(phi, 16))),
                                       _pt_counts(energy * share / total), primary_z, 0.65))

    # Pile-up vertices, soft and spread over eta and phi
    pileup_z = [_clamp(int(round(rng.gauss(0, BEAM_SPREAD))), -500, 500) for _ in range(pileup)]
    while len(particles) < limit and pileup_z:
        z = rng.choice(pileup_z)
        pt = _pt_counts(rng.expovariate(1 / 1.5))
        particles.append(_particle(rng, rng.randint(-1000, 1000), rng.randrange(1024), pt, z, 0.6))
    particles = particles[:limit]

    # Occasional saturated pt
    for particle in particles:
        if rng.random() < saturated_share:
            particle["pt"] = 0xFFFF
    rng.shuffle(particles)
    return {"bx": rng.randrange(0x1000) if bx is None else bx,
            "event_number": rng.randrange(1 << 24) if event_number is None else event_number,
            "rho": rng.randrange(0x1000), "vertices": min(pileup + 1, 0xFF),
            "candidates": particles, "primary_z": primary_z, "pileup_z": pileup_z}


def words_of(event, count=None, crc=None):
    """(tdata, tlast) of header, candidates and trailer, with count and crc to build faults."""
    return event_words(event["bx"], event["event_number"], event["rho"], event["vertices"],
                       event["candidates"], count=count, crc=crc)


def place(inputs, first_edge, words, rng=None, tight=False):
    """Puts one event's words from first_edge with idle edges spread over positions 1 to 72.

    Returns the edge after the trailer."""
    count = len(words)
    if count > SLOT:
        raise ValueError(f"{count} words do not fit positions 0 to 72")
    if tight or rng is None:
        positions = list(range(count))
    else:
        positions = [0] + sorted(rng.sample(range(1, SLOT), count - 1))
    for position, (word, last) in zip(positions, words):
        inputs.put(first_edge + position, word, last)
    return first_edge + positions[-1] + 1


def random_stream(rng, events, first_edge=0, gap=(1, 20), tight_share=0.3, **event_options):
    """Inputs with complete random events one after another, and the event dicts in order."""
    inputs = Inputs()
    placed = []
    edge = first_edge
    for _ in range(events):
        event = random_event(rng, **event_options)
        event["t_h"] = edge
        edge = place(inputs, edge, words_of(event), rng, tight=rng.random() < tight_share)
        event["close_edge"] = edge - 1
        placed.append(event)
        edge += rng.randint(*gap) - 1
    return inputs, placed, edge


def random_registers(rng):
    """Register copies around the reset values, with both signs of A and B."""
    def signed16(value):
        return value & 0xFFFF

    return Registers(
        vertex_window=rng.choice([0, 10, 20, 40, rng.randrange(1024)]),
        rmin2=rng.choice([0, 7, 16, 64, rng.randrange(200)]),
        r02=rng.choice([1638, 5898, 10486, 23593, rng.randrange(200, 0x10000)]),
        region_edge=rng.choice([0, 614, 1024, 1025, rng.randrange(2048)]),
        central_a0=rng.choice([640, rng.randrange(2048)]),
        central_a=signed16(rng.choice([512, 256, -256, rng.randint(-1024, 1024)])),
        central_p0=rng.choice([8, rng.randrange(200)]),
        central_b=signed16(rng.choice([256, -256, rng.randint(-2048, 2048)])),
        central_cut=rng.choice([0, 4, 40, rng.randrange(200)]),
        forward_a0=rng.choice([768, rng.randrange(2048)]),
        forward_a=signed16(rng.choice([384, -384, rng.randint(-1024, 1024)])),
        forward_p0=rng.choice([8, rng.randrange(200)]),
        forward_b=signed16(rng.choice([256, rng.randint(-2048, 2048)])),
        forward_cut=rng.choice([0, 8, rng.randrange(200)]),
    )


def register_writes(inputs, edge, registers):
    """Writes every register that differs from its reset value, one per edge from edge on."""
    default = Registers()
    for name in registers.names():
        value = getattr(registers, name)
        if value != getattr(default, name):
            inputs.write(edge, name, value)
            edge += 1
    return edge
