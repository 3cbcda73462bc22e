import numpy as np
from sklearn.ensemble import GradientBoostingClassifier

FEATURE_MIN = -16384
FEATURE_MAX = 16383
NUM_FEATURES = 16
NUM_TREES = 64
TREE_DEPTH = 4
NODES_PER_TREE = 15
LEAVES_PER_TREE = 16

SEED = 20240
LEARNING_RATE = 0.1
TRAINING_JETS = 12000
SIGNAL_SHARE = 0.35

# A split must lower the weighted squared error of the residuals by this much. It stops some
# trees above depth four, so that the loader's padding is exercised by the trained forest.
MIN_IMPURITY_DECREASE = 0.0003


# JET CLASSES

def class_jets(rng, count, signal):
    """Integer features of count jets of one class, clipped to the 15-bit range."""
    x = np.empty((count, NUM_FEATURES))
    sign = 1.0 if signal else 0.0

    # Gaussian features with shifted means and wider signal tails
    for f in range(6):
        direction = 1.0 if f % 2 else -1.0
        x[:, f] = rng.normal(1500.0 * sign * (1 + f % 3) * direction,
                             3000.0 + 400.0 * f + 800.0 * sign, count)

    # Falling spectra from a common floor
    for f in range(6, 10):
        x[:, f] = rng.exponential(2000.0 if signal else 3500.0, count) - 8000.0

    # Small counts, so many jets sit on and next to each threshold
    for f in range(10, 12):
        x[:, f] = rng.poisson(12.0 if signal else 8.0, count)

    # Flat beyond the range, so both limits are reached
    for f in range(12, 14):
        x[:, f] = rng.uniform(-20000.0, 20000.0, count)

    # Correlated pair and a feature with no information
    x[:, 14] = rng.normal(0.0, 5000.0, count)
    x[:, 15] = 0.6 * x[:, 0] + rng.normal(0.0, 4000.0 if signal else 2500.0, count)

    return np.clip(np.rint(x), FEATURE_MIN, FEATURE_MAX).astype(np.int64)


def jets(rng, count):
    """count jets with class labels (1 signal, 0 background), in random order."""
    labels = (rng.random(count) < SIGNAL_SHARE).astype(np.int64)
    features = np.empty((count, NUM_FEATURES), dtype=np.int64)
    signal = labels == 1
    features[signal] = class_jets(rng, int(signal.sum()), True)
    features[~signal] = class_jets(rng, int((~signal).sum()), False)
    return features, labels


# TRAINING

def train(seed=SEED, count=TRAINING_JETS):
    rng = np.random.default_rng(seed)
    features, labels = jets(rng, count)
    classifier = GradientBoostingClassifier(
        n_estimators=NUM_TREES, max_depth=TREE_DEPTH, learning_rate=LEARNING_RATE,
        min_impurity_decrease=MIN_IMPURITY_DECREASE, random_state=seed)
    classifier.fit(features, labels)
    return classifier


def initial_score(classifier):
    """Trained initial score f0, taken as what the decision function adds to the trees."""
    probe = np.zeros((1, NUM_FEATURES))
    trees = sum(classifier.learning_rate * estimator[0].predict(probe)[0]
                for estimator in classifier.estimators_)
    return float(classifier.decision_function(probe)[0] - trees)


def decision_scores(classifier, features):
    return classifier.decision_function(np.asarray(features, dtype=np.float64))


# FLOAT FOREST IN HEAP ORDER

class FloatForest:
    """The trained forest padded to depth four, with float thresholds and leaf values.

    A padded node has the feature 0 and the threshold FEATURE_MAX, so its walk goes left for
    every feature in range, as in the loaded tables."""

    def __init__(self, features, thresholds, leaves, init):
        self.features = np.asarray(features, dtype=np.int64)          # trees x 15
        self.thresholds = np.asarray(thresholds, dtype=np.float64)    # trees x 15
        self.leaves = np.asarray(leaves, dtype=np.float64)            # trees x 16
        self.init = float(init)

    def leaf_indices(self, jets_features):
        x = np.asarray(jets_features, dtype=np.float64)
        count = x.shape[0]
        trees = np.arange(self.features.shape[0])
        path = np.zeros((count, trees.size), dtype=np.int64)
        for level in range(TREE_DEPTH):
            node = (1 << level) - 1 + path
            feature = self.features[trees, node]
            threshold = self.thresholds[trees, node]
            value = np.take_along_axis(x, feature, axis=1)
            path = 2 * path + (value > threshold)
        return path

    def scores(self, jets_features):
        path = self.leaf_indices(jets_features)
        trees = np.arange(self.leaves.shape[0])
        return self.init + self.leaves[trees, path].sum(axis=1)

    def to_json(self):
        return {"features": self.features.tolist(), "thresholds": self.thresholds.tolist(),
                "leaves": self.leaves.tolist(), "init": self.init}

    @classmethod
    def from_json(cls, data):
        return cls(data["features"], data["thresholds"], data["leaves"], data["init"])


# QUANTIZATION

QUANTIZATION_BOUND = 32.5
DECISION_MARGIN = 33
TARGET_SHARE = 0.999


def compare(scores, float_scores, scale, working_points, float_working_points, worst=10):
    """Fixed scores and decisions against the float forest.

    Returns a dict with the share within the bound, the jets outside it, the 99.9th percentile
    and the largest difference, the worst jets and the working-point decisions that differ,
    with and without the margin."""
    scores = np.asarray(scores, dtype=np.int64)
    scaled = scale * np.asarray(float_scores, dtype=np.float64)
    difference = scores - scaled
    within = np.abs(difference) <= QUANTIZATION_BOUND
    order = np.argsort(-np.abs(difference), kind="stable")[:worst]

    differing = []
    for k, (fixed_point, float_point) in enumerate(zip(working_points, float_working_points)):
        fixed_pass = scores >= fixed_point
        float_pass = np.asarray(float_scores) >= float_point
        for jet in np.flatnonzero(fixed_pass != float_pass):
            differing.append({"jet": int(jet), "working_point": k,
                              "distance": float(scaled[jet] - fixed_point),
                              "fixed": bool(fixed_pass[jet]), "float": bool(float_pass[jet])})
    outside_margin = [d for d in differing if abs(d["distance"]) > DECISION_MARGIN]

    magnitude = np.abs(difference)
    return {
        "jets": int(scores.size),
        "within": int(within.sum()),
        "share": float(within.mean()) if scores.size else 0.0,
        "percentile_99_9": float(np.percentile(magnitude, 99.9)) if scores.size else 0.0,
        "largest": float(magnitude.max()) if scores.size else 0.0,
        "worst": [{"jet": int(j), "score": int(scores[j]), "scaled_float": float(scaled[j]),
                   "difference": float(difference[j])} for j in order],
        "differing": differing,
        "outside_margin": outside_margin,
        "outside_bound": [int(j) for j in np.flatnonzero(~within)],
    }


def report(comparison):
    lines = [
        f"{comparison['within']} of {comparison['jets']} jets "
        f"({100.0 * comparison['share']:.3f}%) within {QUANTIZATION_BOUND} of S x float score, "
        f"target {100.0 * TARGET_SHARE:.1f}%",
        f"absolute difference: 99.9th percentile {comparison['percentile_99_9']:.3f}, "
        f"largest {comparison['largest']:.3f}",
        f"working-point decisions differing: {len(comparison['differing'])}, of which "
        f"{len(comparison['outside_margin'])} more than {DECISION_MARGIN} from the working point",
    ]
    for entry in comparison["worst"]:
        lines.append(f"  jet {entry['jet']}: score {entry['score']}, S x float "
                     f"{entry['scaled_float']:.3f}, difference {entry['difference']:+.3f}")
    for entry in comparison["differing"]:
        lines.append(f"  jet {entry['jet']} WP{entry['working_point']}: fixed "
                     f"{'pass' if entry['fixed'] else 'fail'}, float "
                     f"{'pass' if entry['float'] else 'fail'}, S x float - WP "
                     f"{entry['distance']:+.3f}")
    return "\n".join(lines)
