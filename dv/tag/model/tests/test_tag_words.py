import math
import random
import zlib

import pytest

from tag.model.forest import (Forest, decode_node_register, leaf_address, node_address, node_level,
                              node_register)
from tag.model.words import (classify, crc32_words, decode_feature_word, decode_output_trailer,
                             decode_result_word, event_words, feature_word, header_word, jet_words,
                             output_trailer_word, result_word, trailer_word)


# WORDS

def test_feature_word_fields():
    word = feature_word(2, [-1, 16383, -16384, 5])
    assert word >> 62 == 0b01
    assert (word >> 60) & 3 == 2
    assert word & 0x7FFF == 0x7FFF
    assert (word >> 15) & 0x7FFF == 0x3FFF
    assert (word >> 30) & 0x7FFF == 0x4000
    assert (word >> 45) & 0x7FFF == 5
    assert decode_feature_word(word) == {"index": 2, "features": [-1, 16383, -16384, 5]}


def test_jet_words_put_feature_4i_plus_k_in_word_i():
    features = list(range(100, 116))
    words = jet_words(features)
    for i, word in enumerate(words):
        fields = decode_feature_word(word)
        assert fields["index"] == i
        assert fields["features"] == features[4 * i:4 * i + 4]


@pytest.mark.parametrize("word,last,kind", [
    (header_word(5, 7), 0, "header"),
    (header_word(5, 7), 1, None),
    (header_word(5, 7) | 1 << 61, 0, None),
    (feature_word(0, [0, 0, 0, 0]), 0, "feature"),
    ((1 << 62) | ((1 << 62) - 1), 0, "feature"),
    (feature_word(3, [1, 2, 3, 4]), 1, None),
    (trailer_word(3, 0x1234), 1, "trailer"),
    (trailer_word(3, 0x1234), 0, None),
    (trailer_word(3, 0x1234) | 1 << 39, 1, None),
    (trailer_word(3, 0x1234) | 1 << 61, 1, None),
    (0x0123_4567_89AB_CDEF, 0, None),
    (0, 1, None),
])
def test_well_formed_words(word, last, kind):
    assert classify(word, last) == kind


def test_result_word_layout():
    word = result_word(13, 0b101, -3, -16384, 16383)
    assert word >> 62 == 0b01
    assert (word >> 57) & 0x1F == 0
    assert (word >> 53) & 0xF == 13
    assert (word >> 50) & 7 == 0b101
    assert (word >> 30) & 0xFFFFF == 0xFFFFD
    assert (word >> 15) & 0x7FFF == 0x4000
    assert word & 0x7FFF == 0x3FFF
    assert decode_result_word(word)["score"] == -3


def test_output_trailer_layout():
    word = output_trailer_word(16, 0xDEADBEEF, config_mode=1, broken_jet=1, crc_flag=0, length=1,
                               over_length=1)
    assert word >> 62 == 0b11
    assert [(word >> bit) & 1 for bit in (43, 42, 41, 40, 39)] == [1, 1, 0, 1, 1]
    assert (word >> 32) & 0x7F == 16 and word & 0xFFFFFFFF == 0xDEADBEEF
    assert (word >> 44) & ((1 << 18) - 1) == 0
    assert decode_output_trailer(word)["length"] == 1


def test_crc_is_zlib_over_little_endian_bytes():
    words = [header_word(1, 2), feature_word(0, [1, 2, 3, 4])]
    data = b"".join(w.to_bytes(8, "little") for w in words)
    assert crc32_words(words) == zlib.crc32(data)
    trailer = event_words(words[0], words[1:])[-1]
    assert trailer == (trailer_word(1, zlib.crc32(data)), 1)


# FOREST

def test_node_register_round_trip():
    for feature, threshold in [(0, 0), (15, -16384), (7, 16383), (3, -1)]:
        value = node_register(feature, threshold)
        assert value >> 20 == 0 and (value >> 15) & 1 == 0
        assert decode_node_register(value) == (feature, threshold)
    assert node_address(63, 14) == 0x1000 + 64 * 63 + 56
    assert leaf_address(1, 15) == 0x2000 + 64 + 60


def test_node_levels():
    assert [node_level(n) for n in (0, 1, 2, 3, 6, 7, 14)] == [
        (0, 0), (1, 0), (1, 1), (2, 0), (2, 3), (3, 0), (3, 7)]


def small_forest():
    """Tree 0 with hand-set nodes, every other tree always left to a zero leaf."""
    forest = Forest()
    for tree in range(64):
        forest.nodes[tree] = [(0, 16383)] * 15
        forest.leaves[tree] = [0] * 16
    forest.nodes[0][0] = (0, 10)
    forest.nodes[0][2] = (2, 0)
    forest.nodes[0][5] = (3, 100)
    forest.nodes[0][12] = (4, -1)
    forest.leaves[0] = [100 * j for j in range(16)]
    forest.bias = -7
    forest.working_points = [0, 1000, 1001]
    return forest


def test_hand_worked_tree_walk():
    forest = small_forest()
    features = [0] * 16
    features[0], features[2], features[3], features[4] = 11, 0, 101, -1
    # 11 > 10 right to node 2, 0 <= 0 left to node 5, 101 > 100 right to node 12, -1 <= -1 left
    visited, leaf = forest.path(0, features)
    assert visited == [0, 2, 5, 12]
    assert leaf == 0b1010
    assert forest.score(features) == 1000 - 7
    assert forest.passes(993) == 0b001
    assert forest.passes(1000) == 0b011
    assert forest.passes(1001) == 0b111
    assert forest.passes(-1) == 0

    features[0] = 10
    assert forest.path(0, features)[0][:2] == [0, 1]


def test_walk_reaches_node_from_decisions():
    rng = random.Random(3)
    forest = Forest.random(rng)
    for _ in range(200):
        features = [rng.randint(-2000, 2000) for _ in range(16)]
        tree = rng.randrange(64)
        visited, leaf = forest.path(tree, features)
        decisions = [(leaf >> (3 - k)) & 1 for k in range(4)]
        for level, node in enumerate(visited):
            path = int("".join(map(str, decisions[:level])) or "0", 2)
            assert node == (1 << level) - 1 + path
            feature, threshold = forest.nodes[tree][node]
            assert decisions[level] == int(features[feature] > threshold)


@pytest.mark.parametrize("trained", [13.5, -13.5, 0.5, -0.5, 16382.5, -16383.5, 7.0, -7.0, 2.25])
def test_floor_threshold_keeps_every_integer_decision(trained):
    threshold = math.floor(trained)
    assert -16384 <= threshold <= 16383
    forest = small_forest()
    forest.nodes[0][0] = (0, threshold)
    for x in range(int(trained) - 3, int(trained) + 4):
        features = [x] + [0] * 15
        right = forest.path(0, features)[0][1] == 2
        assert right == (not x <= trained)


def test_padded_tree_always_goes_left():
    forest = small_forest()
    forest.nodes[5] = [(1, 500)] + [(0, 16383)] * 14
    forest.leaves[5] = [0] * 16
    forest.leaves[5][0], forest.leaves[5][8] = 11, 22
    for x0 in (-16384, 0, 16383):
        assert forest.leaf_of(5, [x0, 500] + [0] * 14) == 0
        assert forest.leaf_of(5, [x0, 501] + [0] * 14) == 8


def test_score_range_fits_twenty_bits():
    forest = small_forest()
    for tree in range(64):
        forest.leaves[tree] = [2047] * 16
    forest.bias = (1 << 17) - 1
    assert forest.score([0] * 16) == 131071 + 64 * 2047 < (1 << 19)
    for tree in range(64):
        forest.leaves[tree] = [-2048] * 16
    forest.bias = -(1 << 17)
    assert forest.score([0] * 16) == -131072 - 131072 == -(1 << 18)


def test_undefined_entry_gives_no_score():
    forest = small_forest()
    forest.leaves[0][0] = None
    assert forest.score([0] * 16) is None
    assert forest.score([11, 0, 0, 0] + [0] * 12) is not None
