import zlib

KIND_INVALID = 0b00
KIND_CANDIDATE = 0b01
KIND_HEADER = 0b10
KIND_TRAILER = 0b11

HEADER_RESERVED = ((1 << 6) - 1) << 56
CANDIDATE_RESERVED = ((1 << 4) - 1) << 58
TRAILER_RESERVED = ((1 << 23) - 1) << 39

PID_CHARGED_HADRON, PID_ELECTRON, PID_MUON, PID_PHOTON, PID_NEUTRAL_HADRON = range(5)

MASK64 = (1 << 64) - 1


# BIT HELPERS

def bits(word, high, low):
    return (word >> low) & ((1 << (high - low + 1)) - 1)


def to_signed(value, width):
    value &= (1 << width) - 1
    return value - (1 << width) if value >> (width - 1) else value


def _check(name, value, low, high):
    if not low <= value <= high:
        raise ValueError(f"{name} = {value} outside {low}..{high}")
    return value


def _field(value, high, low):
    return (value & ((1 << (high - low + 1)) - 1)) << low


# INPUT WORDS

def header_word(bx, event_number, rho=0, vertices=0):
    _check("bx", bx, 0, 0xFFF)
    _check("event_number", event_number, 0, 0xFFFFFF)
    _check("rho", rho, 0, 0xFFF)
    _check("vertices", vertices, 0, 0xFF)
    return (_field(KIND_HEADER, 63, 62) | _field(bx, 55, 44) | _field(event_number, 43, 20)
            | _field(rho, 19, 8) | _field(vertices, 7, 0))


def candidate_word(pt, eta, phi, pid=PID_CHARGED_HADRON, z0=0, quality=0):
    _check("pt", pt, 0, 0xFFFF)
    _check("eta", eta, -1024, 1023)
    _check("phi", phi, 0, 0x3FF)
    _check("pid", pid, 0, 7)
    _check("z0", z0, -512, 511)
    _check("quality", quality, 0, 0xFF)
    return (_field(KIND_CANDIDATE, 63, 62) | _field(quality, 57, 50) | _field(z0, 49, 40)
            | _field(pid, 39, 37) | _field(phi, 36, 27) | _field(eta, 26, 16) | _field(pt, 15, 0))


def trailer_word(count, crc):
    _check("count", count, 0, 0x7F)
    _check("crc", crc, 0, 0xFFFFFFFF)
    return _field(KIND_TRAILER, 63, 62) | _field(count, 38, 32) | _field(crc, 31, 0)


def decode_header(word):
    return {"bx": bits(word, 55, 44), "event_number": bits(word, 43, 20), "rho": bits(word, 19, 8),
            "vertices": bits(word, 7, 0)}


def decode_candidate(word):
    return {"pt": bits(word, 15, 0), "eta": to_signed(bits(word, 26, 16), 11),
            "phi": bits(word, 36, 27), "pid": bits(word, 39, 37),
            "z0": to_signed(bits(word, 49, 40), 10), "quality": bits(word, 57, 50)}


def decode_trailer(word):
    return {"count": bits(word, 38, 32), "crc": bits(word, 31, 0)}


def classify(word, last):
    """Kind of a well-formed input word ("header", "candidate" or "trailer"), or None if malformed."""
    word &= MASK64
    kind = word >> 62
    if bool(last) != (kind == KIND_TRAILER):
        return None
    if kind == KIND_HEADER:
        return None if word & HEADER_RESERVED else "header"
    if kind == KIND_CANDIDATE:
        if word & CANDIDATE_RESERVED or bits(word, 39, 37) > PID_NEUTRAL_HADRON:
            return None
        return "candidate"
    if kind == KIND_TRAILER:
        return None if word & TRAILER_RESERVED else "trailer"
    return None


def crc32_words(words):
    return zlib.crc32(b"".join((int(w) & MASK64).to_bytes(8, "little") for w in words))


def _candidate_fields(candidate):
    if isinstance(candidate, dict):
        return {key: candidate[key] for key in ("pt", "eta", "phi", "pid", "z0", "quality")
                if key in candidate}
    return dict(zip(("pt", "eta", "phi", "pid", "z0", "quality"), candidate))


def event_words(bx, event_number, rho, vertices, candidates, count=None, crc=None):
    """Header, candidates and trailer of one event as (tdata, tlast) pairs.

    Candidates are dicts or (pt, eta, phi, pid, ...) tuples. count and crc override the trailer
    fields to build length and CRC faults."""
    words = [header_word(bx, event_number, rho, vertices)]
    words += [candidate_word(**_candidate_fields(c)) for c in candidates]
    if count is None:
        count = min(len(candidates), 127)
    if crc is None:
        crc = crc32_words(words)
    return [(w, 0) for w in words] + [(trailer_word(count, crc), 1)]


# OUTPUT WORDS

def jet_word(pt, eta, phi, count, area, saturated=0):
    _check("pt", pt, 0, 0xFFFF)
    _check("count", count, 0, 0x7F)
    _check("area", area, 0, 0xFF)
    return (_field(KIND_CANDIDATE, 63, 62) | _field(int(saturated), 52, 52) | _field(count, 51, 45)
            | _field(area, 44, 37) | _field(phi, 36, 27) | _field(eta, 26, 16) | _field(pt, 15, 0))


def decode_jet_word(word):
    return {"kind": bits(word, 63, 62), "zero": bits(word, 61, 53), "saturated": bits(word, 52, 52),
            "count": bits(word, 51, 45), "area": bits(word, 44, 37), "phi": bits(word, 36, 27),
            "eta": to_signed(bits(word, 26, 16), 11), "pt": bits(word, 15, 0)}


def jet_record_header(bx, event_number, rho, vertices):
    return header_word(bx, event_number, rho, vertices)


def jet_record_trailer(jet_words, header):
    """Trailer of a jet record: the jet count and the CRC of the header and jet words."""
    return trailer_word(len(jet_words), crc32_words([header] + list(jet_words)))


def tau_word(pt, eta, phi, isolation, charged, neutral, saturated=0):
    _check("pt", pt, 0, 0xFFFF)
    _check("isolation", isolation, 0, 0xFFFF)
    _check("charged", charged, 0, 15)
    _check("neutral", neutral, 0, 15)
    return (_field(KIND_CANDIDATE, 63, 62) | _field(int(saturated), 61, 61) | _field(neutral, 60, 57)
            | _field(charged, 56, 53) | _field(isolation, 52, 37) | _field(phi, 36, 27)
            | _field(eta, 26, 16) | _field(pt, 15, 0))


def decode_tau_word(word):
    return {"kind": bits(word, 63, 62), "saturated": bits(word, 61, 61), "neutral": bits(word, 60, 57),
            "charged": bits(word, 56, 53), "isolation": bits(word, 52, 37), "phi": bits(word, 36, 27),
            "eta": to_signed(bits(word, 26, 16), 11), "pt": bits(word, 15, 0)}


def tau_end_word(bx, event_number, received, n_jets, n_taus, overrun=0, crc=0, length=0,
                 over_length=0):
    _check("received", received, 0, 127)
    _check("n_jets", n_jets, 0, 16)
    _check("n_taus", n_taus, 0, 8)
    return (_field(KIND_TRAILER, 63, 62) | _field(int(overrun), 61, 61) | _field(int(crc), 60, 60)
            | _field(int(length), 59, 59) | _field(int(over_length), 58, 58) | _field(bx, 57, 46)
            | _field(event_number, 45, 22) | _field(received, 21, 15) | _field(n_jets, 14, 10)
            | _field(n_taus, 9, 6))


def decode_tau_end_word(word):
    return {"kind": bits(word, 63, 62), "overrun": bits(word, 61, 61), "crc": bits(word, 60, 60),
            "length": bits(word, 59, 59), "over_length": bits(word, 58, 58), "bx": bits(word, 57, 46),
            "event_number": bits(word, 45, 22), "received": bits(word, 21, 15),
            "n_jets": bits(word, 14, 10), "n_taus": bits(word, 9, 6), "zero": bits(word, 5, 0)}
