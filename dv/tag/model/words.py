from cone.model.words import (KIND_CANDIDATE, KIND_HEADER, KIND_INVALID, KIND_TRAILER, MASK64, bits,
                              crc32_words, decode_header, decode_trailer, header_word, to_signed,
                              trailer_word)

__all__ = ["KIND_INVALID", "KIND_FEATURE", "KIND_HEADER", "KIND_TRAILER", "MASK64", "CRC_MASK",
           "bits", "to_signed", "crc32_words", "header_word", "decode_header", "trailer_word",
           "decode_trailer", "feature_word", "decode_feature_word", "jet_words", "classify",
           "event_words", "result_word", "decode_result_word", "output_trailer_word",
           "decode_output_trailer", "describe", "FEATURE_MIN", "FEATURE_MAX", "kind_of"]

KIND_FEATURE = KIND_CANDIDATE

FEATURE_WIDTH = 15
FEATURE_MIN = -(1 << (FEATURE_WIDTH - 1))
FEATURE_MAX = (1 << (FEATURE_WIDTH - 1)) - 1
FEATURES_PER_WORD = 4
WORDS_PER_JET = 4
SCORE_WIDTH = 20
CRC_MASK = 0xFFFFFFFF

HEADER_RESERVED = ((1 << 6) - 1) << 56
TRAILER_RESERVED = ((1 << 23) - 1) << 39


def _field(value, high, low):
    return (int(value) & ((1 << (high - low + 1)) - 1)) << low


def _check(name, value, low, high):
    if not low <= value <= high:
        raise ValueError(f"{name} = {value} outside {low}..{high}")
    return value


def kind_of(word):
    return (int(word) >> 62) & 3


# INPUT WORDS

def feature_word(index, features):
    """Feature word with index i holding features 4i to 4i + 3 of its jet."""
    _check("index", index, 0, WORDS_PER_JET - 1)
    if len(features) != FEATURES_PER_WORD:
        raise ValueError(f"{len(features)} features in one word")
    word = _field(KIND_FEATURE, 63, 62) | _field(index, 61, 60)
    for k, value in enumerate(features):
        _check(f"feature {k}", value, FEATURE_MIN, FEATURE_MAX)
        word |= _field(value, FEATURE_WIDTH * (k + 1) - 1, FEATURE_WIDTH * k)
    return word


def decode_feature_word(word):
    return {"index": bits(word, 61, 60),
            "features": [to_signed(bits(word, FEATURE_WIDTH * (k + 1) - 1, FEATURE_WIDTH * k),
                                   FEATURE_WIDTH) for k in range(FEATURES_PER_WORD)]}


def jet_words(features):
    """The four feature words of a jet with its 16 features."""
    if len(features) != WORDS_PER_JET * FEATURES_PER_WORD:
        raise ValueError(f"{len(features)} features in one jet")
    return [feature_word(i, features[4 * i:4 * i + 4]) for i in range(WORDS_PER_JET)]


def classify(word, last):
    """Kind of a well-formed input word ("header", "feature" or "trailer"), or None if malformed."""
    word = int(word) & MASK64
    kind = word >> 62
    if bool(last) != (kind == KIND_TRAILER):
        return None
    if kind == KIND_HEADER:
        return None if word & HEADER_RESERVED else "header"
    if kind == KIND_FEATURE:
        return "feature"
    if kind == KIND_TRAILER:
        return None if word & TRAILER_RESERVED else "trailer"
    return None


def event_words(head, body, count=None, crc=None):
    """(tdata, tlast) of a header, body words and a trailer.

    head is a header word, body holds feature words or (tdata, tlast) pairs for malformed words.
    count and crc override the trailer's fields to build length and CRC faults."""
    items = [(head, 0)] + [item if isinstance(item, tuple) else (item, 0) for item in body]
    if count is None:
        count = sum(1 for word, last in items[1:] if classify(word, last) == "feature")
    if crc is None:
        crc = crc32_words([word for word, _ in items])
    return items + [(trailer_word(min(count, 127), crc), 1)]


# OUTPUT WORDS

def result_word(ordinal, passes, score, feature1, feature0):
    _check("ordinal", ordinal, 0, 15)
    _check("passes", passes, 0, 7)
    _check("score", score, -(1 << (SCORE_WIDTH - 1)), (1 << (SCORE_WIDTH - 1)) - 1)
    return (_field(KIND_FEATURE, 63, 62) | _field(ordinal, 56, 53) | _field(passes, 52, 50)
            | _field(score, 49, 30) | _field(feature1, 29, 15) | _field(feature0, 14, 0))


def decode_result_word(word):
    return {"kind": bits(word, 63, 62), "zero": bits(word, 61, 57), "ordinal": bits(word, 56, 53),
            "passes": bits(word, 52, 50), "score": to_signed(bits(word, 49, 30), SCORE_WIDTH),
            "feature1": to_signed(bits(word, 29, 15), FEATURE_WIDTH),
            "feature0": to_signed(bits(word, 14, 0), FEATURE_WIDTH)}


def output_trailer_word(count, crc, config_mode=0, broken_jet=0, crc_flag=0, length=0,
                        over_length=0):
    _check("count", count, 0, 127)
    return (_field(KIND_TRAILER, 63, 62) | _field(config_mode, 43, 43) | _field(broken_jet, 42, 42)
            | _field(crc_flag, 41, 41) | _field(length, 40, 40) | _field(over_length, 39, 39)
            | _field(count, 38, 32) | _field(crc, 31, 0))


def decode_output_trailer(word):
    return {"kind": bits(word, 63, 62), "zero": bits(word, 61, 44), "config_mode": bits(word, 43, 43),
            "broken_jet": bits(word, 42, 42), "crc_flag": bits(word, 41, 41),
            "length": bits(word, 40, 40), "over_length": bits(word, 39, 39),
            "count": bits(word, 38, 32), "crc": bits(word, 31, 0)}


def describe(word):
    """Fields of an output word for messages."""
    if word is None:
        return {"tdata": "any"}
    kind = kind_of(word)
    if kind == KIND_HEADER:
        return {"word": "header", **decode_header(word)}
    if kind == KIND_FEATURE:
        return {"word": "result", **decode_result_word(word)}
    if kind == KIND_TRAILER:
        return {"word": "trailer", **decode_output_trailer(word)}
    return {"kind": kind, "raw": f"0x{word:016x}"}
