#!/usr/bin/env python3
import argparse
import json
import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parents[2]))

from tag.model import floatmodel, loader  # noqa: E402

ACCURACY_JETS = 20480
THRESHOLD_SHARE = 0.3
EXTREME_JETS = 64
WORKING_POINT_QUANTILES = (0.6, 0.8, 0.95)
FLOAT_TOLERANCE = 1e-9

# Kinds of accuracy jets
DRAWN, ON_THRESHOLD, EXTREME = range(3)


def accuracy_jets(rng, forest):
    """Jets of both classes, some moved onto or one above trained thresholds, and some with
    every feature at a limit of the range."""
    features, labels = floatmodel.jets(rng, ACCURACY_JETS)
    kinds = np.full(ACCURACY_JETS, DRAWN, dtype=np.int64)
    splits = loader.trained_nodes(forest)

    # On and next to thresholds
    for jet in np.flatnonzero(rng.random(ACCURACY_JETS) < THRESHOLD_SHARE):
        for _ in range(rng.integers(1, 5)):
            tree, node = splits[rng.integers(len(splits))]
            feature = forest.features[tree][node]
            features[jet, feature] = int(np.floor(forest.thresholds[tree][node])) + rng.integers(2)
        kinds[jet] = ON_THRESHOLD

    # Range limits
    extreme = rng.choice(ACCURACY_JETS, EXTREME_JETS, replace=False)
    limits = np.array([floatmodel.FEATURE_MIN, floatmodel.FEATURE_MAX])
    features[extreme] = limits[rng.integers(2, size=(EXTREME_JETS, floatmodel.NUM_FEATURES))]
    kinds[extreme] = EXTREME
    return features, labels, kinds


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", type=Path, default=loader.CASES)
    args = parser.parse_args()

    # TRAINING
    classifier = floatmodel.train()
    init = floatmodel.initial_score(classifier)
    forest = loader.float_forest(classifier, init)
    depths = np.bincount([e[0].get_depth() for e in classifier.estimators_], minlength=5)

    # JETS AND FLOAT SCORES
    rng = np.random.default_rng(floatmodel.SEED + 1)
    features, labels, kinds = accuracy_jets(rng, forest)
    float_scores = floatmodel.decision_scores(classifier, features)
    walked = forest.scores(features)
    gap = float(np.abs(walked - float_scores).max())
    if gap > FLOAT_TOLERANCE:
        sys.exit(f"heap-order float forest differs from the classifier by {gap}")

    # TABLES
    float_points = [float(np.quantile(float_scores, q)) for q in WORKING_POINT_QUANTILES]
    tables = loader.quantize(forest, float_points)
    scores, _ = loader.scores(tables, features)
    comparison = floatmodel.compare(scores, float_scores, tables.scale, tables.working_points,
                                    float_points)

    if comparison["outside_bound"]:
        sys.exit(f"{len(comparison['outside_bound'])} jets outside the quantization bound")

    # FILES
    args.out.mkdir(parents=True, exist_ok=True)
    forest_data = {
        "generated_by": loader.GENERATOR,
        "seed": floatmodel.SEED,
        "trees_by_depth": depths.tolist(),
        "float_accuracy": float(((float_scores >= 0) == (labels == 1)).mean()),
        "float_working_points": float_points,
        "float_forest": forest.to_json(),
        "tables": tables.to_json(),
    }
    (args.out / loader.FOREST_FILE.name).write_text(json.dumps(forest_data) + "\n")
    np.savez_compressed(args.out / loader.JETS_FILE.name,
                        generated_by=np.array(loader.GENERATOR),
                        features=features.astype(np.int16), labels=labels.astype(np.int8),
                        kinds=kinds.astype(np.int8), float_scores=float_scores)

    print(f"trees by depth 0 to 4: {depths.tolist()}")
    print(f"scale {tables.scale:.6f}, bias {tables.bias}, working points {tables.working_points}")
    print(f"float score of the classifier and of the padded forest agree to {gap:.3g}")
    print(floatmodel.report(comparison))


if __name__ == "__main__":
    main()
