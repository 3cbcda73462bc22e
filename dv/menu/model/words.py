from cone.model.words import (KIND_HEADER, KIND_INVALID, KIND_TRAILER, MASK64, bits, crc32_words,
                              decode_header, decode_trailer, header_word, to_signed, trailer_word)

from .kinematics import JET, RESERVED, SUMS, TAU, Object, cut_bits

__all__ = ["KIND_INVALID", "KIND_OBJECT", "KIND_HEADER", "KIND_TRAILER", "MASK64", "RECORD_MASK",
           "JET", "TAU", "SUMS", "RESERVED", "bits", "to_signed", "kind_of", "header_word",
           "decode_header", "object_word", "jet_word", "tau_word", "sums_word", "decode_object",
           "decode_sums", "object_class", "object_of", "trailer_word", "decode_trailer",
           "crc32_words", "classify", "event_words", "record_word", "decode_record", "describe",
           "describe_word"]

KIND_OBJECT = 0b01
RECORD_MASK = (1 << 128) - 1
SUM_WIDTH = 20

HEADER_RESERVED = ((1 << 6) - 1) << 56
TRAILER_RESERVED = ((1 << 23) - 1) << 39
OBJECT_RESERVED = ((1 << 7) - 1) << 53

TYPE_NAMES = {JET: "jet", TAU: "tau", SUMS: "sums", RESERVED: "reserved"}
FLAG_NAMES = ("missing_trailer", "over_length", "length", "crc", "config_mode", "restart")


def _field(value, high, low):
    return (int(value) & ((1 << (high - low + 1)) - 1)) << low


def _check(name, value, low, high):
    if not low <= value <= high:
        raise ValueError(f"{name} = {value} outside {low}..{high}")
    return value


def kind_of(word):
    return (int(word) >> 62) & 3


# INPUT WORDS

def object_word(object_type, pt, eta, phi, quality=0, area=0, reserved=0):
    """A word of kind 01 in the jet layout, with any type so that malformed objects can be built."""
    _check("object_type", object_type, 0, 3)
    _check("pt", pt, 0, 0xFFFF)
    _check("eta", eta, -1024, 1023)
    _check("phi", phi, 0, 1023)
    _check("quality", quality, 0, 0xFF)
    _check("area", area, 0, 0xFF)
    _check("reserved", reserved, 0, 0x7F)
    return (_field(KIND_OBJECT, 63, 62) | _field(object_type, 61, 60) | _field(reserved, 59, 53)
            | _field(quality, 52, 45) | _field(area, 44, 37) | _field(phi, 36, 27)
            | _field(eta, 26, 16) | _field(pt, 15, 0))


def jet_word(pt, eta, phi, quality=0, area=0, reserved=0):
    return object_word(JET, pt, eta, phi, quality, area, reserved)


def tau_word(pt, eta, phi, quality=0, area=0, reserved=0):
    return object_word(TAU, pt, eta, phi, quality, area, reserved)


def sums_word(ht, mhtx, mhty):
    _check("ht", ht, 0, (1 << SUM_WIDTH) - 1)
    _check("mhtx", mhtx, -(1 << (SUM_WIDTH - 1)), (1 << (SUM_WIDTH - 1)) - 1)
    _check("mhty", mhty, -(1 << (SUM_WIDTH - 1)), (1 << (SUM_WIDTH - 1)) - 1)
    return (_field(KIND_OBJECT, 63, 62) | _field(SUMS, 61, 60) | _field(mhty, 59, 40)
            | _field(mhtx, 39, 20) | _field(ht, 19, 0))


def decode_object(word):
    return {"object_type": bits(word, 61, 60), "reserved": bits(word, 59, 53),
            "quality": bits(word, 52, 45), "area": bits(word, 44, 37), "phi": bits(word, 36, 27),
            "eta": to_signed(bits(word, 26, 16), 11), "pt": bits(word, 15, 0)}


def decode_sums(word):
    return {"ht": bits(word, 19, 0), "mhtx": to_signed(bits(word, 39, 20), SUM_WIDTH),
            "mhty": to_signed(bits(word, 59, 40), SUM_WIDTH)}


def object_of(word, cuts=None, index=None):
    """The Object of a jet or tau word, with its cut bits when a list of Cut is given."""
    fields = decode_object(word)
    obj = Object(fields["object_type"], fields["pt"], fields["eta"], fields["phi"],
                 fields["quality"], 0, index)
    if cuts is None:
        return obj
    return Object(obj.object_type, obj.pt, obj.eta, obj.phi, obj.quality, cut_bits(cuts, obj),
                  index)


def object_class(word):
    """What the menu makes of a received object word: "jet", "tau", "sums" or "malformed"."""
    object_type = bits(word, 61, 60)
    if object_type == RESERVED:
        return "malformed"
    if object_type != SUMS and int(word) & OBJECT_RESERVED:
        return "malformed"
    return TYPE_NAMES[object_type]


def classify(word, last):
    """Framing kind of an input word ("header", "object" or "trailer"), or None if malformed."""
    word = int(word) & MASK64
    kind = word >> 62
    if bool(last) != (kind == KIND_TRAILER):
        return None
    if kind == KIND_HEADER:
        return None if word & HEADER_RESERVED else "header"
    if kind == KIND_OBJECT:
        return "object"
    if kind == KIND_TRAILER:
        return None if word & TRAILER_RESERVED else "trailer"
    return None


def event_words(header, objects, count=None, crc=None):
    """(tdata, tlast) of a header, its body and a trailer.

    objects holds object words, or (tdata, tlast) pairs for any other word inside the event.
    count and crc override the trailer's fields to build length and CRC faults."""
    items = [(int(header), 0)]
    items += [(int(item[0]), int(item[1])) if isinstance(item, tuple) else (int(item), 0)
              for item in objects]
    if count is None:
        count = sum(1 for word, last in items[1:] if classify(word, last) == "object")
    if crc is None:
        crc = crc32_words([word for word, _ in items])
    return items + [(trailer_word(min(count, 0x7F), crc), 1)]


# DECISION RECORD

def record_word(bx, event_number, fired=0, passed=0, accept=0, evaluated=0, missing_trailer=0,
                over_length=0, length=0, crc=0, config_mode=0, restart=0):
    return (_field(bx, 115, 104) | _field(event_number, 103, 80) | _field(restart, 71, 71)
            | _field(config_mode, 70, 70) | _field(crc, 69, 69) | _field(length, 68, 68)
            | _field(over_length, 67, 67) | _field(missing_trailer, 66, 66)
            | _field(evaluated, 65, 65) | _field(accept, 64, 64) | _field(passed, 63, 32)
            | _field(fired, 31, 0))


def decode_record(tdata):
    tdata = int(tdata)
    return {"zero_high": bits(tdata, 127, 116), "bx": bits(tdata, 115, 104),
            "event_number": bits(tdata, 103, 80), "zero_low": bits(tdata, 79, 72),
            "restart": bits(tdata, 71, 71), "config_mode": bits(tdata, 70, 70),
            "crc": bits(tdata, 69, 69), "length": bits(tdata, 68, 68),
            "over_length": bits(tdata, 67, 67), "missing_trailer": bits(tdata, 66, 66),
            "evaluated": bits(tdata, 65, 65), "accept": bits(tdata, 64, 64),
            "passed": bits(tdata, 63, 32), "fired": bits(tdata, 31, 0)}


def describe(tdata):
    """One line of a record's fields for messages."""
    if tdata is None:
        return "any record"
    fields = decode_record(tdata)
    flags = [name for name in FLAG_NAMES if fields[name]] or ["none"]
    text = (f"bx 0x{fields['bx']:03x} event {fields['event_number']} "
            f"evaluated {fields['evaluated']} accept {fields['accept']} "
            f"fired 0x{fields['fired']:08x} passed 0x{fields['passed']:08x} "
            f"flags {','.join(flags)}")
    if fields["zero_high"] or fields["zero_low"]:
        text += f" nonzero reserved bits 0x{fields['zero_high']:03x} 0x{fields['zero_low']:02x}"
    return text


def describe_word(word, last=0):
    """Fields of an input word for messages."""
    word = int(word) & MASK64
    kind = classify(word, last)
    if kind == "header":
        return {"word": "header", **decode_header(word)}
    if kind == "trailer":
        return {"word": "trailer", **decode_trailer(word)}
    if kind == "object":
        name = object_class(word)
        fields = decode_sums(word) if name == "sums" else decode_object(word)
        return {"word": name, **fields}
    return {"word": "malformed", "tdata": f"0x{word:016x}", "tlast": int(last)}
