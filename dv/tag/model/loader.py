import json
import math
from dataclasses import dataclass
from pathlib import Path

import numpy as np

from .floatmodel import (FEATURE_MAX, LEAVES_PER_TREE, NODES_PER_TREE, NUM_FEATURES, NUM_TREES,
                         TREE_DEPTH, FloatForest)

THRESHOLD_MIN = -(1 << 14)
THRESHOLD_MAX = (1 << 14) - 1
LEAF_MIN = -(1 << 11)
LEAF_MAX = (1 << 11) - 1
BIAS_MIN = -(1 << 17)
BIAS_MAX = (1 << 17) - 1
WORKING_POINT_MIN = -(1 << 19)
WORKING_POINT_MAX = (1 << 19) - 1
NUM_WORKING_POINTS = 3

PADDING = (0, THRESHOLD_MAX)

# TABLE BUS
THRESHOLD_WIDTH = 15
LEAF_WIDTH = 12
TABLE_DATA_WIDTH = 4 + THRESHOLD_WIDTH

ROOT = Path(__file__).resolve().parents[3]
CASES = ROOT / "dv" / "tests" / "cases"
FOREST_FILE = CASES / "tag_forest.json"
JETS_FILE = CASES / "tag_jets.npz"
GENERATOR = "dv/tag/model/gen_cases.py"


def round_nearest(value):
    """Nearest integer, halves to the even one."""
    return int(round(value))


# TABLES

@dataclass
class Tables:
    nodes: list             # nodes[t][n] = (feature, threshold)
    leaves: list            # leaves[t][j]
    bias: int
    working_points: list    # WP_0 to WP_2
    scale: float = 1.0

    def __post_init__(self):
        self.nodes = [[(int(f), int(th)) for f, th in tree] for tree in self.nodes]
        self.leaves = [[int(v) for v in tree] for tree in self.leaves]
        self.working_points = [int(w) for w in self.working_points]
        self.bias = int(self.bias)
        self.check()

    def check(self):
        assert len(self.nodes) == NUM_TREES and len(self.leaves) == NUM_TREES
        for tree in self.nodes:
            assert len(tree) == NODES_PER_TREE
            for feature, threshold in tree:
                assert 0 <= feature < NUM_FEATURES, feature
                assert THRESHOLD_MIN <= threshold <= THRESHOLD_MAX, threshold
        for tree in self.leaves:
            assert len(tree) == LEAVES_PER_TREE
            assert all(LEAF_MIN <= v <= LEAF_MAX for v in tree), tree
        assert BIAS_MIN <= self.bias <= BIAS_MAX, self.bias
        assert len(self.working_points) == NUM_WORKING_POINTS
        assert all(WORKING_POINT_MIN <= w <= WORKING_POINT_MAX for w in self.working_points)

    def to_json(self):
        return {"scale": self.scale, "bias": self.bias, "working_points": self.working_points,
                "nodes": [[list(node) for node in tree] for tree in self.nodes],
                "leaves": self.leaves}

    @classmethod
    def from_json(cls, data):
        return cls(nodes=data["nodes"], leaves=data["leaves"], bias=data["bias"],
                   working_points=data["working_points"], scale=data["scale"])

    # ARRAYS FOR MANY JETS
    def arrays(self):
        features = np.array([[f for f, _ in tree] for tree in self.nodes], dtype=np.int64)
        thresholds = np.array([[th for _, th in tree] for tree in self.nodes], dtype=np.int64)
        return features, thresholds, np.array(self.leaves, dtype=np.int64)


# INTEGER WALK

def leaf_index(nodes, features):
    """Leaf d0 d1 d2 d3 that one jet reaches in one tree."""
    path = 0
    for level in range(TREE_DEPTH):
        feature, threshold = nodes[(1 << level) - 1 + path]
        path = 2 * path + (1 if features[feature] > threshold else 0)
    return path


def score(tables, features):
    total = tables.bias
    for nodes, leaves in zip(tables.nodes, tables.leaves):
        total += leaves[leaf_index(nodes, features)]
    return total


def passes(tables, value):
    """Working-point bits, bit k set when working point k passes."""
    return sum(1 << k for k, point in enumerate(tables.working_points) if value >= point)


def evaluate(tables, features):
    value = score(tables, features)
    return value, passes(tables, value)


def scores(tables, jets_features):
    """Integer scores and working-point bits of many jets."""
    features, thresholds, leaves = tables.arrays()
    x = np.asarray(jets_features, dtype=np.int64)
    trees = np.arange(NUM_TREES)
    path = np.zeros((x.shape[0], NUM_TREES), dtype=np.int64)
    for level in range(TREE_DEPTH):
        node = (1 << level) - 1 + path
        value = np.take_along_axis(x, features[trees, node], axis=1)
        path = 2 * path + (value > thresholds[trees, node])
    total = tables.bias + leaves[trees, path].sum(axis=1)
    bits = np.zeros(x.shape[0], dtype=np.int64)
    for k, point in enumerate(tables.working_points):
        bits |= (total >= point).astype(np.int64) << k
    return total, bits


# TRAINED FOREST TO TABLES

def heap_tree(tree, learning_rate):
    """One trained tree in heap order, padded to depth four.

    Returns the node features, the float thresholds and the leaf values (learning rate
    included). A padded node keeps the feature 0 and the threshold FEATURE_MAX."""
    features = [PADDING[0]] * NODES_PER_TREE
    thresholds = [float(FEATURE_MAX)] * NODES_PER_TREE
    leaves = [None] * LEAVES_PER_TREE

    def place(node, heap, level):
        left, right = tree.children_left[node], tree.children_right[node]
        if left == right:
            path = heap - ((1 << level) - 1)
            span = 1 << (TREE_DEPTH - level)
            value = learning_rate * float(tree.value[node].ravel()[0])
            leaves[path * span:(path + 1) * span] = [value] * span
            return
        assert level < TREE_DEPTH, "tree deeper than four"
        features[heap] = int(tree.feature[node])
        thresholds[heap] = float(tree.threshold[node])
        place(left, 2 * heap + 1, level + 1)
        place(right, 2 * heap + 2, level + 1)

    place(0, 0, 0)
    return features, thresholds, leaves


def filled(trees):
    """Trees in heap order, with empty trees added up to 64. An empty tree has every node
    padded and every leaf 0."""
    assert len(trees) <= NUM_TREES, f"{len(trees)} trees"
    empty = ([PADDING[0]] * NODES_PER_TREE, [float(FEATURE_MAX)] * NODES_PER_TREE,
             [0.0] * LEAVES_PER_TREE)
    return list(trees) + [empty] * (NUM_TREES - len(trees))


def float_forest(classifier, init):
    trees = filled([heap_tree(estimator[0].tree_, classifier.learning_rate)
                    for estimator in classifier.estimators_])
    return FloatForest([t[0] for t in trees], [t[1] for t in trees], [t[2] for t in trees], init)


def choose_scale(forest):
    """Largest scale that keeps every leaf in 12 bits and the bias in 18 bits."""
    largest = float(np.abs(forest.leaves).max())
    scale = LEAF_MAX / largest if largest > 0.0 else 1.0
    if forest.init != 0.0:
        scale = min(scale, BIAS_MAX / abs(forest.init))
    assert scale > 0.0
    return scale


def quantize(forest, float_working_points, scale=None):
    """Tables of a float forest by the loading rules: floor of each threshold, round(S v) of
    each leaf, round(S f0) as the bias and round(S w) of each working point, clamped to 20
    bits."""
    scale = choose_scale(forest) if scale is None else scale
    assert scale > 0.0
    nodes = [[(int(f), int(math.floor(th))) for f, th in zip(features, thresholds)]
             for features, thresholds in zip(forest.features, forest.thresholds)]
    leaves = [[round_nearest(scale * v) for v in tree] for tree in forest.leaves]
    return Tables(nodes=nodes, leaves=leaves, bias=round_nearest(scale * forest.init),
                  working_points=[min(WORKING_POINT_MAX, max(WORKING_POINT_MIN,
                                                             round_nearest(scale * w)))
                                  for w in float_working_points],
                  scale=scale)


def trained_nodes(forest):
    """(tree, node) of every node that came from training, padding left out."""
    found = []
    for t in range(NUM_TREES):
        stack = [(0, 0)]
        while stack:
            node, level = stack.pop()
            if level >= TREE_DEPTH:
                continue
            is_split = not (forest.features[t][node] == PADDING[0]
                            and forest.thresholds[t][node] == float(FEATURE_MAX))
            if is_split:
                found.append((t, node))
                stack += [(2 * node + 1, level + 1), (2 * node + 2, level + 1)]
    return found


# WORDS

def node_data(feature, threshold):
    """Table bus data of a node, {feature, threshold}."""
    return (feature << THRESHOLD_WIDTH) | (threshold & ((1 << THRESHOLD_WIDTH) - 1))


def leaf_data(value):
    """Table bus data of a leaf, the 12-bit value zero-extended."""
    return value & ((1 << LEAF_WIDTH) - 1)


# GENERATED CASES

def read_cases():
    """Tables, float forest, float working points and jets written by the generator."""
    missing = [str(path.relative_to(ROOT)) for path in (FOREST_FILE, JETS_FILE)
               if not path.exists()]
    if missing:
        raise FileNotFoundError(f"{', '.join(missing)} missing: run {GENERATOR}")
    data = json.loads(FOREST_FILE.read_text())
    with np.load(JETS_FILE) as stored:
        jets = {name: stored[name] for name in stored.files}
    tables = Tables.from_json(data["tables"])
    forest = FloatForest.from_json(data["float_forest"])
    return tables, forest, data["float_working_points"], jets
