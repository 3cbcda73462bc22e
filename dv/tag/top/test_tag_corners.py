import random
from types import SimpleNamespace

import cocotb
import numpy as np

from tag.model import loader
from tag.model.floatmodel import FEATURE_MAX, FEATURE_MIN, FloatForest
from tag.model.forest import Forest
from tag.model.loader import BIAS_MAX, BIAS_MIN, LEAF_MAX, LEAF_MIN, PADDING, Tables
from tag.model.reference import REG
from tag.model.words import decode_result_word, event_words, jet_words, kind_of
from tag.top.tag_stimulus import EventSource, spread
from tag.top.tag_tb import TagBench

NUM_TREES = 64
STUMPS = 60
NUM_FEATURES = 16
LOAD_EDGES = 7000
CONFIG_POLLS = 20


def forest_of(tables):
    return Forest(nodes=[list(tree) for tree in tables.nodes],
                  leaves=[list(tree) for tree in tables.leaves], bias=tables.bias,
                  working_points=list(tables.working_points))


def extreme_jet(rng):
    return [rng.choice((FEATURE_MIN, FEATURE_MAX)) for _ in range(NUM_FEATURES)]


class Expected:
    """Result words expected in output order, from the loader's own walk."""

    def __init__(self):
        self.words = []

    def add(self, tables, jets):
        for ordinal, features in enumerate(jets):
            score, passes = loader.evaluate(tables, features)
            self.words.append({"ordinal": ordinal, "passes": passes, "score": score,
                               "feature1": features[1], "feature0": features[0]})

    def problems(self, bench):
        seen = [decode_result_word(tdata) for _, tdata, _, tlast in bench.words
                if kind_of(tdata) == 0b01 and not tlast]
        found = []
        if len(seen) != len(self.words):
            found.append(f"{len(seen)} result words, {len(self.words)} expected")
        for index, (want, got) in enumerate(zip(self.words, seen)):
            got = {key: got[key] for key in want}
            if got != want:
                found.append(f"result word {index}: expected {want}, seen {got}")
        return found


def event_items(rng, source, jets, idle=0):
    body = [word for features in jets for word in jet_words(features)]
    words = event_words(source.head(), body)
    return spread(words, rng, len(words) + idle, "first")


async def to_configuration(bench):
    transfer = await bench.write(REG["CONTROL"], 0)
    assert transfer.pslverr == 0, "write of CONTROL refused"
    for _ in range(CONFIG_POLLS):
        if await bench.config_active():
            return
    raise AssertionError(f"CONFIG_ACTIVE not set after {CONFIG_POLLS} reads of STATUS")


async def check(bench, expected):
    problems = []
    try:
        await bench.finish()
    except AssertionError as error:
        problems.append(f"model comparison: {error}")
    problems += expected.problems(bench)
    for line in problems:
        bench.log.error(line)
    assert not problems, f"{len(problems)} problems, first: {problems[0]}"


# TESTS

@cocotb.test()
async def empty_events_and_score_bounds(dut):
    rng = random.Random(cocotb.RANDOM_SEED)
    source = EventSource(rng)
    bench = await TagBench.create(dut, budget=5 * LOAD_EDGES)
    expected = Expected()

    # Every leaf and the bias at one end, scores on, above and below the working points
    bounds = ((LEAF_MIN, BIAS_MIN), (LEAF_MAX, BIAS_MAX), (LEAF_MIN, BIAS_MAX),
              (LEAF_MAX, BIAS_MIN))
    for index, (leaf, bias) in enumerate(bounds):
        total = bias + NUM_TREES * leaf
        points = [[total, total + 1, total - 1], [total - 1, total, total + 1],
                  [total + 1, total - 1, total]][index % 3]
        nodes = [[(rng.randrange(NUM_FEATURES), rng.choice((loader.THRESHOLD_MIN,
                                                             loader.THRESHOLD_MAX, 0)))
                  for _ in range(15)] for _ in range(NUM_TREES)]
        tables = Tables(nodes=nodes, leaves=[[leaf] * 16 for _ in range(NUM_TREES)], bias=bias,
                        working_points=points)
        if index:
            await to_configuration(bench)
        await bench.load(forest_of(tables))

        # Empty events around one of 16 jets with every feature at a limit
        jets = [extreme_jet(rng) for _ in range(16)]
        items = event_items(rng, source, [])
        items += event_items(rng, source, jets, idle=rng.randint(0, 8))
        items += event_items(rng, source, [])
        expected.add(tables, jets)
        await bench.play(items)
        bench.log.info("leaves %d, bias %d: score %d, working points %s", leaf, bias, total,
                       points)

    await check(bench, expected)


@cocotb.test()
async def scores_on_working_points(dut):
    rng = random.Random(cocotb.RANDOM_SEED + 1)
    source = EventSource(rng)
    tables, _, _, stored = loader.read_cases()
    picked = rng.sample(range(stored["features"].shape[0]), 16)
    jets = [[int(x) for x in stored["features"][k]] for k in picked]
    scores = [loader.score(tables, features) for features in jets]
    bench = await TagBench.create(dut, budget=3 * LOAD_EDGES)
    expected = Expected()
    await bench.load(forest_of(tables))

    # Each working point on a score, one above a score and one below a score, in turn
    for shift in range(3):
        on, under, over = rng.sample(range(16), 3)
        points = [0, 0, 0]
        points[shift] = scores[on]
        points[(shift + 1) % 3] = scores[under] + 1
        points[(shift + 2) % 3] = scores[over] - 1
        await to_configuration(bench)
        await bench.write_registers({f"WP{k}": points[k] & 0xFFFFF for k in range(3)})
        await bench.write_registers({"CONTROL": 1})
        tables.working_points = points
        expected.add(tables, jets)
        items = event_items(rng, source, jets, idle=rng.randint(0, 8))
        await bench.play(items)
        bench.log.info("working points %s: jet %d on WP%d, jet %d one below WP%d, jet %d one "
                       "above WP%d", points, on, shift, under, (shift + 1) % 3, over,
                       (shift + 2) % 3)

    await check(bench, expected)


def stump(feature, threshold, left, right):
    """A trained tree of depth one, in the arrays of a fitted regression tree."""
    return SimpleNamespace(children_left=[1, -1, -1], children_right=[2, -1, -1],
                           feature=[feature, -2, -2], threshold=[threshold, -2.0, -2.0],
                           value=np.array([[[0.0]], [[left]], [[right]]]))


@cocotb.test()
async def shallow_trees(dut):
    rng = random.Random(cocotb.RANDOM_SEED + 2)
    source = EventSource(rng)

    # Stumps through the loader, thresholds at both ends of the range among them, and the
    # forest filled up to 64 trees with empty ones
    trees = []
    for t in range(STUMPS):
        edge_choice = rng.random()
        if edge_choice < 0.1:
            threshold = FEATURE_MIN + 0.5
        elif edge_choice < 0.2:
            threshold = FEATURE_MAX - 0.5
        else:
            threshold = rng.randint(FEATURE_MIN, FEATURE_MAX - 1) + 0.5
        trees.append(loader.heap_tree(stump(t % NUM_FEATURES, threshold, rng.uniform(-1, 1),
                                            rng.uniform(-1, 1)), 1.0))
    trees = loader.filled(trees)
    forest = FloatForest([t[0] for t in trees], [t[1] for t in trees], [t[2] for t in trees],
                         rng.uniform(-2, 2))
    tables = loader.quantize(forest, [-0.5, 0.0, 0.5])
    for t in range(STUMPS):
        assert tables.nodes[t][1:] == [PADDING] * 14, f"tree {t} not padded: {tables.nodes[t]}"
        assert len(set(tables.leaves[t][:8])) == 1 and len(set(tables.leaves[t][8:])) == 1
    for t in range(STUMPS, NUM_TREES):
        assert tables.nodes[t] == [PADDING] * 15 and tables.leaves[t] == [0] * 16

    # Features on each root threshold, one above it, and at the range limits
    jets = []
    for _ in range(64):
        features = extreme_jet(rng)
        for t in rng.sample(range(STUMPS), 8):
            feature, threshold = tables.nodes[t][0]
            features[feature] = min(FEATURE_MAX, threshold + rng.randrange(2))
        jets.append(features)
    float_scores = forest.scores(np.array(jets))
    fixed = np.array([loader.score(tables, features) for features in jets])
    assert np.all(np.abs(fixed - tables.scale * float_scores) <= 32.5)

    bench = await TagBench.create(dut, budget=LOAD_EDGES + 2000)
    expected = Expected()
    await bench.load(forest_of(tables))
    items = []
    for start in range(0, len(jets), 16):
        items += event_items(rng, source, jets[start:start + 16], idle=rng.randint(0, 4))
        expected.add(tables, jets[start:start + 16])
    bench.log.info("%d stumps and %d empty trees, scale %.3f, bias %d, working points %s", STUMPS,
                   NUM_TREES - STUMPS, tables.scale,
                   tables.bias, tables.working_points)
    await bench.play(items)
    await check(bench, expected)
