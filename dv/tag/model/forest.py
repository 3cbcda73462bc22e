from dataclasses import dataclass, field

from .words import to_signed

NUM_TREES = 64
NUM_FEATURES = 16
DEPTH = 4
NODES_PER_TREE = (1 << DEPTH) - 1
LEAVES_PER_TREE = 1 << DEPTH
NUM_WORKING_POINTS = 3

THRESHOLD_WIDTH = 15
LEAF_WIDTH = 12
BIAS_WIDTH = 18
WORKING_POINT_WIDTH = 20

THRESHOLD_MIN, THRESHOLD_MAX = -(1 << 14), (1 << 14) - 1
LEAF_MIN, LEAF_MAX = -(1 << 11), (1 << 11) - 1
BIAS_MIN, BIAS_MAX = -(1 << 17), (1 << 17) - 1
WORKING_POINT_MIN, WORKING_POINT_MAX = -(1 << 19), (1 << 19) - 1

# REGISTER WINDOWS
NODE_BASE = 0x1000
LEAF_BASE = 0x2000
TABLE_END = 0x3000
TREE_STRIDE = 64
NODE_FEATURE_LSB = 16


def node_address(tree, node):
    return NODE_BASE + TREE_STRIDE * tree + 4 * node


def leaf_address(tree, leaf):
    return LEAF_BASE + TREE_STRIDE * tree + 4 * leaf


def node_register(feature, threshold):
    """NODE t.n as written and read over APB."""
    return (feature & 0xF) << NODE_FEATURE_LSB | (threshold & 0x7FFF)


def decode_node_register(value):
    return (value >> NODE_FEATURE_LSB) & 0xF, to_signed(value & 0x7FFF, THRESHOLD_WIDTH)


def leaf_register(value):
    return value & 0xFFF


def node_level(node):
    """Level l and path of heap node n: l = floor(log2(n + 1)), path = n - (2^l - 1)."""
    level = (node + 1).bit_length() - 1
    return level, node - ((1 << level) - 1)


@dataclass
class Forest:
    """Tables and registers that score a jet. An entry that is None holds no defined value."""
    nodes: list = field(default_factory=lambda: [[None] * NODES_PER_TREE for _ in range(NUM_TREES)])
    leaves: list = field(default_factory=lambda: [[None] * LEAVES_PER_TREE for _ in range(NUM_TREES)])
    bias: int = 0
    working_points: list = field(default_factory=lambda: [0] * NUM_WORKING_POINTS)

    def copy(self):
        return Forest([list(tree) for tree in self.nodes], [list(tree) for tree in self.leaves],
                      self.bias, list(self.working_points))

    def forget_tables(self):
        self.nodes = [[None] * NODES_PER_TREE for _ in range(NUM_TREES)]
        self.leaves = [[None] * LEAVES_PER_TREE for _ in range(NUM_TREES)]

    def defined(self):
        return (all(n is not None for tree in self.nodes for n in tree)
                and all(v is not None for tree in self.leaves for v in tree))

    # EVALUATION
    def path(self, tree, features):
        """Nodes visited and the leaf reached in one tree, or None past an undefined node."""
        node, visited = 0, []
        for _ in range(DEPTH):
            visited.append(node)
            entry = self.nodes[tree][node]
            if entry is None:
                return visited, None
            feature, threshold = entry
            right = int(features[feature] > threshold)
            node = 2 * node + 1 + right
        return visited, node - NODES_PER_TREE

    def leaf_of(self, tree, features):
        return self.path(tree, features)[1]

    def score(self, features):
        """BIAS plus the 64 leaf values, or None when the walk meets an undefined entry."""
        total = self.bias
        for tree in range(NUM_TREES):
            leaf = self.leaf_of(tree, features)
            if leaf is None or self.leaves[tree][leaf] is None:
                return None
            total += self.leaves[tree][leaf]
        return total

    def passes(self, score):
        return sum(1 << k for k, wp in enumerate(self.working_points) if score >= wp)

    # RANDOM CONTENT
    @classmethod
    def random(cls, rng, spread=None):
        """Random tables whose thresholds fall among features drawn within +-spread."""
        spread = spread or rng.choice([64, 1024, 1 << 14])
        forest = cls()
        for tree in range(NUM_TREES):
            for node in range(NODES_PER_TREE):
                threshold = max(THRESHOLD_MIN, min(THRESHOLD_MAX, rng.randint(-spread, spread)))
                if rng.random() < 0.03:
                    threshold = rng.choice([THRESHOLD_MIN, THRESHOLD_MAX, -1, 0])
                forest.nodes[tree][node] = (rng.randrange(NUM_FEATURES), threshold)
            for leaf in range(LEAVES_PER_TREE):
                value = rng.randint(LEAF_MIN, LEAF_MAX)
                if rng.random() < 0.03:
                    value = rng.choice([LEAF_MIN, LEAF_MAX, 0])
                forest.leaves[tree][leaf] = value
        forest.bias = rng.choice([0, BIAS_MIN, BIAS_MAX, rng.randint(BIAS_MIN, BIAS_MAX)])
        # Working points near the bias, where about half the jets pass
        forest.working_points = sorted(
            max(WORKING_POINT_MIN, min(WORKING_POINT_MAX, forest.bias + rng.randint(-15000, 15000)))
            for _ in range(NUM_WORKING_POINTS))
        return forest
