import random

import cocotb
import numpy as np

from tag.model import floatmodel, loader
from tag.model.forest import Forest
from tag.model.words import decode_result_word, event_words, jet_words, kind_of
from tag.top.tag_stimulus import EventSource, spread
from tag.top.tag_tb import TagBench

MAX_JETS = 16
LOAD_EDGES = 7000
FLOAT_AGREEMENT = 1e-9
WORST_SHOWN = 10


def forest_of(tables):
    return Forest(nodes=[list(tree) for tree in tables.nodes],
                  leaves=[list(tree) for tree in tables.leaves], bias=tables.bias,
                  working_points=list(tables.working_points))


def events_of(rng, source, features):
    """Items of clean events of one to 16 jets that carry the jets in order. Most events are
    sent with no idle edge, the others with a few idle edges anywhere."""
    items = []
    start = 0
    while start < len(features):
        count = min(rng.randint(1, MAX_JETS), len(features) - start)
        body = [word for jet in features[start:start + count] for word in jet_words(jet)]
        words = event_words(source.head(), body)
        length = len(words) if rng.random() < 0.7 else len(words) + rng.randint(1, 6)
        items += spread(words, rng, length, "first")
        start += count
    return items


@cocotb.test()
async def trained_forest_against_float(dut):
    rng = random.Random(cocotb.RANDOM_SEED)
    tables, float_forest, float_points, stored = loader.read_cases()
    features = stored["features"].astype(np.int64)
    float_scores = stored["float_scores"]
    jets = [[int(x) for x in row] for row in features]
    problems = []

    # STORED CASES
    # The stored float scores come from the classifier, and the padded float forest and the
    # loaded tables must give them back here, with no classifier.
    walked = float_forest.scores(features)
    gap = float(np.abs(walked - float_scores).max())
    if gap > FLOAT_AGREEMENT:
        problems.append(f"padded float forest differs from the stored float scores by {gap}")
    requantized = loader.quantize(float_forest, float_points, tables.scale)
    if requantized.to_json() != tables.to_json():
        problems.append("stored tables differ from the loading rules applied to the float forest")
    own_scores, own_passes = loader.scores(tables, features)

    # RUN
    items = events_of(rng, EventSource(rng), jets)
    bench = await TagBench.create(dut, budget=len(items) + LOAD_EDGES + 2000)
    await bench.load(forest_of(tables))
    await bench.play(items)
    try:
        result = await bench.finish()
    except AssertionError as error:
        problems.append(f"model comparison: {error}")
        result = bench.result

    # SCORES SEEN
    seen = [decode_result_word(tdata) for _, tdata, _, tlast in bench.words
            if kind_of(tdata) == 0b01 and not tlast]
    if len(seen) == len(jets):
        scores = np.array([word["score"] for word in seen], dtype=np.int64)
        passes = np.array([word["passes"] for word in seen], dtype=np.int64)
        origin = "result words"
    else:
        problems.append(f"{len(seen)} result words for {len(jets)} jets")
        scores, passes = own_scores, own_passes
        origin = "the loader's own walk, since the result words are missing"
    if not np.array_equal(scores, own_scores) or not np.array_equal(passes, own_passes):
        first = int(np.flatnonzero((scores != own_scores) | (passes != own_passes))[0])
        problems.append(f"jet {first}: score {scores[first]} bits {passes[first]:03b}, the "
                        f"loader's walk gives {own_scores[first]} bits {own_passes[first]:03b}")
    if result is not None:
        model_scores = [jet.score for event in result.complete_events() for jet in event.jets]
        if model_scores != own_scores.tolist():
            problems.append("reference model and loader walk give different scores")

    # FLOAT
    comparison = floatmodel.compare(scores, float_scores, tables.scale, tables.working_points,
                                    float_points, worst=WORST_SHOWN)
    bench.log.info("scores from %s; scale %.6f, bias %d, working points %s (float %s)", origin,
                   tables.scale, tables.bias, tables.working_points,
                   ", ".join(f"{w:.6f}" for w in float_points))
    for line in floatmodel.report(comparison).splitlines():
        bench.log.info("%s", line)
    bench.log.info("figures: %d jets in %d events, %.3f%% within the bound, 99.9th percentile "
                   "%.2f, largest %.2f, %d working-point decisions differ, %d of them more than "
                   "%d from the working point", comparison["jets"],
                   len(result.complete_events()) if result else 0, 100 * comparison["share"],
                   comparison["percentile_99_9"], comparison["largest"],
                   len(comparison["differing"]), len(comparison["outside_margin"]),
                   floatmodel.DECISION_MARGIN)
    if comparison["outside_bound"]:
        jet = comparison["outside_bound"][0]
        problems.append(f"{len(comparison['outside_bound'])} jets outside the bound, first jet "
                        f"{jet}: score {scores[jet]}, S x float "
                        f"{tables.scale * float_scores[jet]:.3f}")
    if comparison["share"] < floatmodel.TARGET_SHARE:
        problems.append(f"{100 * comparison['share']:.3f}% of jets within the bound, target "
                        f"{100 * floatmodel.TARGET_SHARE:.1f}%")
    if comparison["outside_margin"]:
        entry = comparison["outside_margin"][0]
        problems.append(f"{len(comparison['outside_margin'])} working-point decisions differ "
                        f"more than {floatmodel.DECISION_MARGIN} from the working point, first "
                        f"jet {entry['jet']} WP{entry['working_point']}")
    for line in problems:
        bench.log.error(line)
    assert not problems, f"{len(problems)} problems, first: {problems[0]}"
