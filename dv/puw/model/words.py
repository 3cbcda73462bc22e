from cone.model.words import (KIND_TRAILER, MASK64, bits, candidate_word, classify, crc32_words,
                              decode_candidate, decode_header, decode_trailer, event_words,
                              header_word, to_signed, trailer_word)

__all__ = ["MASK64", "bits", "candidate_word", "classify", "crc32_words", "decode_candidate",
           "decode_header", "decode_trailer", "event_words", "header_word", "to_signed",
           "trailer_word", "with_weight", "with_pt", "output_trailer", "vertex_record",
           "decode_vertex_record", "RECORD_FIELDS", "is_charged", "is_neutral", "KIND_TRAILER"]

CHARGED_PIDS = (0, 1, 2)
NEUTRAL_PIDS = (3, 4)
WEIGHT_MASK = 0xFF << 50
PT_MASK = 0xFFFF
CRC_MASK = 0xFFFFFFFF


def is_charged(word):
    return bits(word, 39, 37) in CHARGED_PIDS


def is_neutral(word):
    return bits(word, 39, 37) in NEUTRAL_PIDS


def with_weight(word, w):
    return (word & ~WEIGHT_MASK & MASK64) | ((w & 0xFF) << 50)


def with_pt(word, pt):
    return (word & ~PT_MASK & MASK64) | (pt & PT_MASK)


def output_trailer(header, kept_words, inverted):
    """Trailer of an output event: kept count and CRC, inverted after an input length or CRC fault."""
    crc = crc32_words([header, *kept_words])
    if inverted:
        crc ^= CRC_MASK
    return trailer_word(len(kept_words), crc)


# VERTEX RECORD

RECORD_FIELDS = (                     # name, high, low
    ("bx", 95, 84),
    ("event_number", 83, 60),
    ("vertex_z", 59, 50),
    ("vertex_bin", 49, 44),
    ("window_sum", 43, 28),
    ("associated", 27, 21),
    ("dropped", 20, 14),
    ("kept_neutral", 13, 7),
    ("zero", 6, 4),
    ("no_vertex", 3, 3),
    ("over_length", 2, 2),
    ("length", 1, 1),
    ("crc", 0, 0),
)


def vertex_record(**values):
    """The 96-bit record from its fields, with vertex_z signed and missing fields zero."""
    record = 0
    for name, high, low in RECORD_FIELDS:
        value = int(values.pop(name, 0))
        width = high - low + 1
        if name != "vertex_z" and not 0 <= value < 1 << width:
            raise ValueError(f"{name} = {value} does not fit {width} bits")
        record |= (value & ((1 << width) - 1)) << low
    if values:
        raise ValueError(f"unknown record fields {sorted(values)}")
    return record


def decode_vertex_record(record):
    fields = {name: bits(record, high, low) for name, high, low in RECORD_FIELDS}
    fields["vertex_z"] = to_signed(fields["vertex_z"], 10)
    return fields
