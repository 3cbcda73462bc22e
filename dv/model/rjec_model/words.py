import zlib

KIND_INVALID = 0b00
KIND_JET = 0b01
KIND_HEADER = 0b10
KIND_TRAILER = 0b11

HEADER_RESERVED = ((1 << 6) - 1) << 56
JET_RESERVED = ((1 << 9) - 1) << 53
TRAILER_RESERVED = ((1 << 23) - 1) << 39

MASK64 = (1 << 64) - 1


# BIT HELPERS

def bits(word, high, low):
    return (word >> low) & ((1 << (high - low + 1)) - 1)


def to_signed(value, width):
    value &= (1 << width) - 1
    return value - (1 << width) if value >> (width - 1) else value


def to_unsigned(value, width):
    return value & ((1 << width) - 1)


def _check(name, value, low, high):
    if not low <= value <= high:
        raise ValueError(f"{name} = {value} outside {low}..{high}")
    return value


# INPUT WORD ENCODERS

def header_word(bx, event_number, rho, vertices):
    _check("bx", bx, 0, 0xFFF)
    _check("event_number", event_number, 0, 0xFFFFFF)
    _check("rho", rho, 0, 0xFFF)
    _check("vertices", vertices, 0, 0xFF)
    return (KIND_HEADER << 62) | (bx << 44) | (event_number << 20) | (rho << 8) | vertices


def jet_word(pt, eta, phi, area, quality=0):
    _check("pt", pt, 0, 0xFFFF)
    _check("eta", eta, -1024, 1023)
    _check("phi", phi, 0, 0x3FF)
    _check("area", area, 0, 0xFF)
    _check("quality", quality, 0, 0xFF)
    return ((KIND_JET << 62) | (quality << 45) | (area << 37) | (phi << 27)
            | (to_unsigned(eta, 11) << 16) | pt)


def trailer_word(jet_count, crc):
    _check("jet_count", jet_count, 0, 0x7F)
    _check("crc", crc, 0, 0xFFFFFFFF)
    return (KIND_TRAILER << 62) | (jet_count << 32) | crc


def crc32_words(words):
    return zlib.crc32(b"".join((w & MASK64).to_bytes(8, "little") for w in words))


def _jet_fields(jet):
    if isinstance(jet, dict):
        return (jet["pt"], jet["eta"], jet["phi"], jet["area"], jet.get("quality", 0))
    return tuple(jet) + (0,) * (5 - len(jet))


def event_words(bx, event_number, rho, vertices, jets, jet_count=None, crc=None):
    """Header, jets and trailer of one event as (data, last) pairs.

    jet_count and crc override the trailer fields to build length and CRC faults."""
    words = [header_word(bx, event_number, rho, vertices)]
    words += [jet_word(*_jet_fields(jet)) for jet in jets]
    if jet_count is None:
        jet_count = min(len(jets), 127)
    if crc is None:
        crc = crc32_words(words)
    return [(w, 0) for w in words] + [(trailer_word(jet_count, crc), 1)]


# INPUT WORD DECODERS

def classify(data, last):
    """'header', 'jet' or 'trailer' for a well-formed word, else 'malformed'."""
    kind = data >> 62
    if kind == KIND_HEADER and not data & HEADER_RESERVED and not last:
        return "header"
    if kind == KIND_JET and not data & JET_RESERVED and not last:
        return "jet"
    if kind == KIND_TRAILER and not data & TRAILER_RESERVED and last:
        return "trailer"
    return "malformed"


def decode_header(data):
    return {"bx": bits(data, 55, 44), "event_number": bits(data, 43, 20),
            "rho": bits(data, 19, 8), "vertices": bits(data, 7, 0)}


def decode_jet(data):
    return {"quality": bits(data, 52, 45), "area": bits(data, 44, 37), "phi": bits(data, 36, 27),
            "eta": to_signed(bits(data, 26, 16), 11), "pt": bits(data, 15, 0)}


def decode_trailer(data):
    return {"jet_count": bits(data, 38, 32), "crc": bits(data, 31, 0)}
