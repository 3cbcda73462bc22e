import zlib

import pytest

from menu.model.words import (MASK64, classify, crc32_words, decode_header, decode_object,
                              decode_record, decode_sums, decode_trailer, describe, describe_word,
                              event_words, header_word, jet_word, object_class, object_of,
                              object_word, record_word, sums_word, tau_word, trailer_word)
from menu.model.kinematics import TAU, Cut, Object


def test_header_layout():
    word = header_word(0xABC, 0x123456, 0x789, 0x5A)
    assert word == 0b10 << 62 | 0xABC << 44 | 0x123456 << 20 | 0x789 << 8 | 0x5A
    assert decode_header(word) == {"bx": 0xABC, "event_number": 0x123456, "rho": 0x789,
                                   "vertices": 0x5A}
    assert classify(word, 0) == "header"
    assert classify(word, 1) is None
    assert classify(word | 1 << 56, 0) is None


def test_jet_and_tau_layout():
    word = jet_word(0xFFFF, -1024, 1023, quality=0xA5, area=0x3C)
    assert word >> 62 == 0b01 and word >> 60 & 3 == 0
    assert word & 0xFFFF == 0xFFFF
    assert word >> 16 & 0x7FF == 0x400
    assert word >> 27 & 0x3FF == 1023
    assert word >> 37 & 0xFF == 0x3C
    assert word >> 45 & 0xFF == 0xA5
    assert decode_object(word) == {"object_type": 0, "reserved": 0, "quality": 0xA5, "area": 0x3C,
                                   "phi": 1023, "eta": -1024, "pt": 0xFFFF}
    tau = tau_word(7, 5, 3)
    assert tau >> 60 & 3 == 1 and object_class(tau) == "tau"
    assert object_class(word) == "jet"
    with pytest.raises(ValueError):
        jet_word(0x10000, 0, 0)
    with pytest.raises(ValueError):
        jet_word(1, 1024, 0)


def test_sums_layout():
    word = sums_word(0xFFFFF, -(1 << 19), (1 << 19) - 1)
    assert word >> 60 == 0b0110
    assert word & 0xFFFFF == 0xFFFFF
    assert word >> 20 & 0xFFFFF == 0x80000
    assert word >> 40 & 0xFFFFF == 0x7FFFF
    assert decode_sums(word) == {"ht": 0xFFFFF, "mhtx": -(1 << 19), "mhty": (1 << 19) - 1}
    assert object_class(word) == "sums"


def test_malformed_objects_are_well_formed_for_framing():
    reserved_type = object_word(3, 1, 0, 0)
    broken_jet = jet_word(1, 0, 0, reserved=0x40)
    for word in (reserved_type, broken_jet, object_word(1, 1, 0, 0, reserved=1)):
        assert classify(word, 0) == "object"
        assert classify(word, 1) is None
        assert object_class(word) == "malformed"
    assert object_class(sums_word(0, -1, -1)) == "sums"


def test_trailer_and_invalid_words():
    word = trailer_word(127, 0xDEADBEEF)
    assert word == 0b11 << 62 | 127 << 32 | 0xDEADBEEF
    assert decode_trailer(word) == {"count": 127, "crc": 0xDEADBEEF}
    assert classify(word, 1) == "trailer"
    assert classify(word, 0) is None
    assert classify(word | 1 << 39, 1) is None
    assert classify(0x1234, 0) is None and classify(0x1234, 1) is None


def test_crc_is_zlib_over_little_endian_images():
    words = [header_word(1, 2), jet_word(3, -4, 5)]
    image = b"".join(w.to_bytes(8, "little") for w in words)
    assert crc32_words(words) == zlib.crc32(image)
    assert crc32_words([0x0102030405060708]) == zlib.crc32(bytes([8, 7, 6, 5, 4, 3, 2, 1]))


def test_event_words_count_and_crc():
    head = header_word(5, 6)
    body = [jet_word(1, 2, 3), (0x1234, 0), tau_word(4, 5, 6), object_word(3, 0, 0, 0)]
    items = event_words(head, body)
    assert items[0] == (head, 0) and items[2] == (0x1234, 0)
    trailer = decode_trailer(items[-1][0])
    assert items[-1][1] == 1
    assert trailer["count"] == 3
    assert trailer["crc"] == crc32_words([w for w, _ in items[:-1]])
    forced = event_words(head, body, count=9, crc=7)
    assert decode_trailer(forced[-1][0]) == {"count": 9, "crc": 7}


def test_record_layout():
    tdata = record_word(0xABC, 0x123456, fired=0x89ABCDEF, passed=0x01234567, accept=1,
                        evaluated=1, missing_trailer=1, over_length=1, length=1, crc=1,
                        config_mode=1, restart=1)
    assert tdata == (0xABC << 104 | 0x123456 << 80 | 0xFF << 64 | 0x01234567 << 32 | 0x89ABCDEF)
    assert tdata >> 116 == 0 and tdata >> 72 & 0xFF == 0
    fields = decode_record(tdata)
    assert fields["bx"] == 0xABC and fields["event_number"] == 0x123456
    assert fields["passed"] == 0x01234567 and fields["fired"] == 0x89ABCDEF
    assert all(fields[name] == 1 for name in ("restart", "config_mode", "crc", "length",
                                              "over_length", "missing_trailer", "evaluated",
                                              "accept"))
    for bit, name in enumerate(("accept", "evaluated", "missing_trailer", "over_length", "length",
                                "crc", "config_mode", "restart")):
        single = decode_record(1 << (64 + bit))
        assert [key for key, value in single.items() if value] == [name]
    assert decode_record(1 << 120)["zero_high"] == 0x10


def test_describe():
    text = describe(record_word(0x12, 34, fired=1, evaluated=1, length=1))
    assert "bx 0x012" in text and "event 34" in text and "flags length" in text
    assert "reserved" in describe(1 << 127)
    assert describe(None) == "any record"
    assert describe_word(jet_word(1, 2, 3))["word"] == "jet"
    assert describe_word(0x55)["word"] == "malformed"
    assert describe_word(trailer_word(1, 2), 1)["count"] == 1
    assert MASK64 == (1 << 64) - 1


def test_object_of_a_word():
    word = tau_word(300, -12, 700, quality=9, area=200)
    assert object_of(word) == Object(TAU, 300, -12, 700, 9)
    cuts = [Cut(TAU, 300, 12), Cut(TAU, 301, 12), Cut(TAU, 0, 11)] + [Cut()] * 13
    assert object_of(word, cuts, 4) == Object(TAU, 300, -12, 700, 9, 0b001, 4)
