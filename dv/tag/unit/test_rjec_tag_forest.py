import random

import cocotb
from cocotb.clock import Clock
from cocotb.handle import Immediate
from cocotb.triggers import FallingEdge, RisingEdge, Timer

from packing import Layout
from tag.model import loader
from tag.model.loader import (BIAS_MAX, BIAS_MIN, LEAF_MAX, LEAF_MIN, THRESHOLD_MAX,
                              THRESHOLD_MIN, WORKING_POINT_MAX, WORKING_POINT_MIN, Tables)

FOREST_LATENCY = 21
JET_SPACING = 4
NUM_TREES = 64
NODES_PER_TREE = 15
LEAVES_PER_TREE = 16
NUM_FEATURES = 16
NUM_WORKING_POINTS = 3
FEATURE_WIDTH = 15
FEATURE_MIN = -(1 << 14)
FEATURE_MAX = (1 << 14) - 1
MAX_ORDINAL = 15
RESTORE_MARGIN = 2        # edges between the last restoring write and the next jet
SHOWN = 8

JET = Layout(("valid", 1), ("ordinal", 4), ("features", NUM_FEATURES * FEATURE_WIDTH))
RESULT = Layout(("valid", 1), ("ordinal", 4), ("passes", 3), ("score", 20), ("feature1", 15),
                ("feature0", 15))
TABLE_ADDR = Layout(("leaf", 1), ("tree", 6), ("entry", 4))
TABLE_WRITE = Layout(("valid", 1), ("addr", TABLE_ADDR.width), ("data", loader.TABLE_DATA_WIDTH))
RESULT_SIGNED = ("score", "feature1", "feature0")
PROBE = "probe"


def pack_features(features):
    word = 0
    for index, value in enumerate(features):
        word |= (value & ((1 << FEATURE_WIDTH) - 1)) << (FEATURE_WIDTH * index)
    return word


def pack_working_points(points):
    word = 0
    for k, point in enumerate(points):
        word |= (point & 0xFFFFF) << (20 * k)
    return word


# TABLES

def every_entry():
    """(is leaf, tree, entry) of every table entry."""
    return ([(False, t, n) for t in range(NUM_TREES) for n in range(NODES_PER_TREE)]
            + [(True, t, j) for t in range(NUM_TREES) for j in range(LEAVES_PER_TREE)])


def table_value(tables, is_leaf, tree, entry):
    return tables.leaves[tree][entry] if is_leaf else tables.nodes[tree][entry]


def entry_data(is_leaf, value):
    return loader.leaf_data(value) if is_leaf else loader.node_data(*value)


def edge_heavy(rng, low, high, share=0.08):
    draw = rng.random()
    if draw < share:
        return low
    if draw < 2 * share:
        return high
    return rng.randint(low, high)


def random_tables(rng):
    nodes = [[(rng.randrange(NUM_FEATURES), edge_heavy(rng, THRESHOLD_MIN, THRESHOLD_MAX))
              for _ in range(NODES_PER_TREE)] for _ in range(NUM_TREES)]
    leaves = [[edge_heavy(rng, LEAF_MIN, LEAF_MAX) for _ in range(LEAVES_PER_TREE)]
              for _ in range(NUM_TREES)]
    return Tables(nodes=nodes, leaves=leaves, bias=edge_heavy(rng, BIAS_MIN, BIAS_MAX, 0.05),
                  working_points=[0] * NUM_WORKING_POINTS)


def random_value(rng, is_leaf):
    if is_leaf:
        return rng.randint(LEAF_MIN, LEAF_MAX)
    return rng.randrange(NUM_FEATURES), rng.randint(THRESHOLD_MIN, THRESHOLD_MAX)


# JETS

def visited(tables, tree, features):
    """Nodes visited by a jet in one tree, root first."""
    nodes, path = [], 0
    for level in range(4):
        node = (1 << level) - 1 + path
        nodes.append(node)
        feature, threshold = tables.nodes[tree][node]
        path = 2 * path + (features[feature] > threshold)
    return nodes


def random_jet(rng, tables, pins=6):
    """Random features, with some moved onto a visited node's threshold or one above it."""
    draw = rng.random()
    if draw < 0.05:
        features = [rng.choice((FEATURE_MIN, FEATURE_MAX)) for _ in range(NUM_FEATURES)]
    else:
        features = [edge_heavy(rng, FEATURE_MIN, FEATURE_MAX, 0.03) for _ in range(NUM_FEATURES)]
    for _ in range(rng.randrange(pins + 1)):
        tree = rng.randrange(NUM_TREES)
        node = rng.choice(visited(tables, tree, features))
        feature, threshold = tables.nodes[tree][node]
        features[feature] = min(FEATURE_MAX, threshold + rng.randrange(2))
    return features


def threshold_hits(tables, features):
    """Visits with the feature on the threshold, and one above it."""
    on = above = 0
    for tree in range(NUM_TREES):
        for node in visited(tables, tree, features):
            feature, threshold = tables.nodes[tree][node]
            on += features[feature] == threshold
            above += features[feature] == threshold + 1
    return on, above


# BENCH

class Bench:
    def __init__(self, dut, rng):
        self.dut = dut
        self.rng = rng
        self.edge = 0
        self.tables = None            # what the jets must be scored with
        self.content = {}             # what the tables hold, (is leaf, tree, entry) -> value
        self.bias = 0
        self.working_points = [0] * NUM_WORKING_POINTS
        self.expected = {}            # edge read -> result
        self.jet_edges = []
        self.free_from = None         # first edge the bias, working points and tables may change
        self.hold = True
        self.last_busy = 0
        self.busy_spans = []
        self.errors = []
        self.results = 0
        self.reads = 0
        self.hits = [0, 0]
        self.probed = {}              # jet edge -> result, for jets whose inputs change in flight
        self.busy_at = {}

    async def start(self):
        dut = self.dut
        dut.rst_ni.value = Immediate(0)
        dut.clk_i.value = Immediate(0)
        self._drive_idle()
        await Timer(1, unit="ns")
        cocotb.start_soon(Clock(dut.clk_i, 2, unit="ns").start(start_high=False))
        cocotb.start_soon(self._count())
        for _ in range(3):
            await FallingEdge(dut.clk_i)
        dut.rst_ni.value = 1

    async def _count(self):
        while True:
            await RisingEdge(self.dut.clk_i)
            self.edge += 1

    def _drive_idle(self):
        dut = self.dut
        dut.jet_i.value = 0
        dut.bias_i.value = 0
        dut.working_points_i.value = 0
        dut.table_write_i.value = 0
        dut.table_read_addr_i.value = 0

    def error(self, text):
        self.errors.append(f"edge {self.edge + 1}: {text}")
        self.dut._log.error("edge %d: %s", self.edge + 1, text)

    # ONE EDGE
    async def step(self, jet=None, ordinal=0, write=None, read=None, probe=False, override=None):
        """Checks what the next edge samples from the outputs and drives what it samples of the
        inputs. jet is a feature list, write is (is leaf, tree, entry, value) and read is
        (is leaf, tree, entry), random when not given. A probe jet's result is recorded, not
        checked, and override replaces the bias or the working points at this edge only."""
        await FallingEdge(self.dut.clk_i)
        edge = self.edge + 1
        self._check_result(edge)
        self._check_busy(edge, jet is not None)
        dut = self.dut

        # Read-back in the same cycle, before this step's write is sampled
        if read is None:
            is_leaf = self.rng.random() < 0.5
            read = (is_leaf, self.rng.randrange(NUM_TREES),
                    self.rng.randrange(LEAVES_PER_TREE if is_leaf else NODES_PER_TREE))
        dut.table_read_addr_i.value = TABLE_ADDR.pack(leaf=read[0], tree=read[1], entry=read[2])
        await Timer(1, unit="ps")
        self._check_read(read)

        # Jet
        if jet is not None:
            if self.jet_edges and edge - self.jet_edges[-1] < JET_SPACING:
                raise RuntimeError(f"jets at edges {self.jet_edges[-1]} and {edge}")
            score, passes = loader.evaluate(self.tables, jet)
            self.expected[edge + FOREST_LATENCY] = PROBE if probe else {
                "valid": 1, "ordinal": ordinal, "passes": passes, "score": score,
                "feature1": jet[1], "feature0": jet[0]}
            self.jet_edges.append(edge)
            self.free_from = None
            on, above = threshold_hits(self.tables, jet)
            self.hits[0] += on
            self.hits[1] += above
            dut.jet_i.value = JET.pack(valid=1, ordinal=ordinal, features=pack_features(jet))
        else:
            dut.jet_i.value = JET.pack(valid=0, ordinal=self.rng.randrange(16),
                                       features=self.rng.getrandbits(240))

        # Table write
        if write is not None:
            is_leaf, tree, entry, value = write
            self.content[(is_leaf, tree, entry)] = value
            address = TABLE_ADDR.pack(leaf=is_leaf, tree=tree, entry=entry)
            dut.table_write_i.value = TABLE_WRITE.pack(valid=1, addr=address,
                                                       data=entry_data(is_leaf, value))
        else:
            dut.table_write_i.value = TABLE_WRITE.pack(valid=0, addr=self.rng.getrandbits(11),
                                                       data=self.rng.getrandbits(19))

        # Bias and working points, scrambled once every jet has passed its compare
        if self.free_from is not None and edge >= self.free_from and not self.hold:
            dut.bias_i.value = self.rng.getrandbits(18)
            dut.working_points_i.value = self.rng.getrandbits(60)
        else:
            override = override or {}
            dut.bias_i.value = override.get("bias", self.bias) & 0x3FFFF
            dut.working_points_i.value = pack_working_points(
                override.get("working_points", self.working_points))
        return edge

    async def idle(self, count=1):
        for _ in range(count):
            await self.step()

    # CHECKS
    def _check_result(self, edge):
        value = self.dut.result_o.value
        expected = self.expected.pop(edge, None)
        if not value.is_resolvable:
            self.error(f"result_o unknown ({value})")
            return
        got = RESULT.unpack(int(value), signed=RESULT_SIGNED)
        if expected is None:
            if got["valid"]:
                self.error(f"result_o valid with no jet sampled {FOREST_LATENCY} edges before: "
                           f"{got}")
            return
        self.results += 1
        if expected == PROBE:
            self.probed[edge - FOREST_LATENCY] = got
            return
        if got != expected:
            self.error(f"result of the jet sampled at edge {edge - FOREST_LATENCY}: expected "
                       f"{expected}, seen {got}")

    def _check_busy(self, edge, jet_now):
        value = self.dut.busy_o.value
        if not value.is_resolvable:
            self.error(f"busy_o unknown ({value})")
            return
        busy = int(value)
        self.busy_at[edge] = busy
        last_jet = self.jet_edges[-1] if self.jet_edges else None
        if last_jet == edge - 1 and not busy:
            self.error("busy_o low in the cycle after a jet was sampled")
        if busy and (last_jet is None or edge - last_jet > FOREST_LATENCY):
            self.error(f"busy_o high {edge - last_jet if last_jet else 'many'} edges after the "
                       "last jet was sampled")
        if busy and not self.last_busy and last_jet != edge - 1:
            self.error("busy_o rose with no jet sampled at the edge before")
        if not busy and self.last_busy and last_jet is not None:
            self.busy_spans.append(edge - last_jet)
        if not busy and not jet_now and self.free_from is None:
            # The register block sets CONFIG_ACTIVE at this edge at the earliest, so a write
            # takes effect one edge later and is sampled here one edge after that.
            self.free_from = edge + 2
        self.last_busy = busy

    def _check_read(self, address):
        value = self.dut.table_read_data_o.value
        expected = self.content.get(address)
        if expected is None:
            return
        self.reads += 1
        is_leaf, tree, entry = address
        if not value.is_resolvable:
            self.error(f"table_read_data_o unknown for {'leaf' if is_leaf else 'node'} "
                       f"{tree}.{entry}")
            return
        want = entry_data(is_leaf, expected)
        if int(value) != want:
            self.error(f"table_read_data_o for {'leaf' if is_leaf else 'node'} {tree}.{entry}: "
                       f"expected 0x{want:05x}, seen 0x{int(value):05x}")

    # TABLES AND REGISTERS
    async def load(self, tables):
        """Writes every entry, one per edge, in random order."""
        entries = every_entry()
        self.rng.shuffle(entries)
        for is_leaf, tree, entry in entries:
            await self.step(write=(is_leaf, tree, entry, table_value(tables, is_leaf, tree, entry)))
        self.tables = tables

    async def wait_free(self):
        """Returns when the next step drives an edge at or after free_from."""
        while self.free_from is None or self.edge + 2 < self.free_from:
            await self.step()

    async def scramble(self, jet, count=16):
        """Overwrites entries the last jet read, then restores them, while no jet is in flight."""
        await self.wait_free()
        self.hold = False
        entries = []
        for tree in self.rng.sample(range(NUM_TREES), count):
            nodes = visited(self.tables, tree, jet)
            path = nodes[-1] - 7
            leaf = 2 * path + (jet[self.tables.nodes[tree][nodes[-1]][0]]
                               > self.tables.nodes[tree][nodes[-1]][1])
            entries.append(self.rng.choice([(True, tree, leaf), (False, tree, nodes[-1])]))
        for is_leaf, tree, entry in entries:
            await self.step(write=(is_leaf, tree, entry, random_value(self.rng, is_leaf)))
        await self.idle(self.rng.randrange(4))
        for is_leaf, tree, entry in entries:
            await self.step(write=(is_leaf, tree, entry,
                                   table_value(self.tables, is_leaf, tree, entry)))

    def set_registers(self, bias=None, working_points=None):
        """New bias and working points, driven from the next edge on."""
        self.hold = True
        if bias is not None:
            self.bias = bias
            self.tables.bias = bias
        if working_points is not None:
            self.working_points = list(working_points)
            self.tables.working_points = list(working_points)

    async def burst(self, jets, spacing):
        """Sends jets with the given gaps, each at least JET_SPACING."""
        self.hold = True
        await self.idle(RESTORE_MARGIN)
        for index, (features, ordinal) in enumerate(jets):
            await self.step(jet=features, ordinal=ordinal)
            await self.idle(spacing[index] - 1)

    async def drain(self):
        await self.idle(FOREST_LATENCY + 4)
        if self.expected:
            self.error(f"{len(self.expected)} results never checked")

    async def read_all(self):
        for address in every_entry():
            await self.step(read=address)

    def finish(self, name):
        log = self.dut._log
        spans = sorted(set(self.busy_spans))
        log.info("%s: %d results checked, %d table reads, %d visits on a threshold and %d one "
                 "above, busy_o fell %s edges after the last jet", name, self.results, self.reads,
                 self.hits[0], self.hits[1], spans)
        assert not self.errors, f"{len(self.errors)} errors, first: " + "; ".join(
            self.errors[:SHOWN])


def spacing_of(rng, count):
    return [JET_SPACING if rng.random() < 0.5 else rng.randint(JET_SPACING + 1, 12)
            for _ in range(count)]


def working_points_near(rng, scores):
    """One working point on a score, one a unit above one and one a unit below one."""
    if not scores or rng.random() < 0.2:
        return [rng.randint(WORKING_POINT_MIN, WORKING_POINT_MAX) for _ in range(3)]
    return [rng.choice(scores), rng.choice(scores) + 1, rng.choice(scores) - 1]


async def random_bursts(bench, rng, bursts):
    for _ in range(bursts):
        count = rng.randint(1, 16)
        jets = [(random_jet(rng, bench.tables), rng.randrange(MAX_ORDINAL + 1))
                for _ in range(count)]
        bias = rng.randint(BIAS_MIN, BIAS_MAX) if rng.random() < 0.7 else bench.bias
        bench.set_registers(bias=bias)
        scores = [loader.score(bench.tables, features) for features, _ in jets]
        bench.set_registers(working_points=working_points_near(rng, scores))
        await bench.burst(jets, spacing_of(rng, count))
        await bench.scramble(jets[-1][0])


# TESTS

@cocotb.test(timeout_time=2000, timeout_unit="us")
async def random_tables_and_jets(dut):
    rng = random.Random(cocotb.RANDOM_SEED)
    bench = Bench(dut, rng)
    await bench.start()
    await bench.idle(2)
    for _ in range(3):
        tables = random_tables(rng)
        await bench.wait_free()
        await bench.load(tables)
        await bench.read_all()
        await random_bursts(bench, rng, 40)
    await bench.drain()
    bench.finish("random tables")


@cocotb.test(timeout_time=2000, timeout_unit="us")
async def extremes(dut):
    rng = random.Random(cocotb.RANDOM_SEED + 1)
    bench = Bench(dut, rng)
    await bench.start()
    await bench.idle(2)

    # Score bounds: every leaf at one end, the bias at the same end
    for leaf, bias in ((LEAF_MIN, BIAS_MIN), (LEAF_MAX, BIAS_MAX), (LEAF_MIN, BIAS_MAX),
                       (LEAF_MAX, BIAS_MIN)):
        nodes = [[(rng.randrange(NUM_FEATURES), rng.choice((THRESHOLD_MIN, THRESHOLD_MAX)))
                  for _ in range(NODES_PER_TREE)] for _ in range(NUM_TREES)]
        tables = Tables(nodes=nodes, leaves=[[leaf] * LEAVES_PER_TREE] * NUM_TREES, bias=bias,
                        working_points=[0] * NUM_WORKING_POINTS)
        await bench.wait_free()
        await bench.load(tables)
        await bench.read_all()
        total = bias + NUM_TREES * leaf
        bench.set_registers(bias=bias, working_points=[total, total + 1, total - 1])
        jets = [([rng.choice((FEATURE_MIN, FEATURE_MIN + 1, FEATURE_MAX - 1, FEATURE_MAX))
                  for _ in range(NUM_FEATURES)], ordinal) for ordinal in range(16)]
        await bench.burst(jets, [JET_SPACING] * len(jets))
        await bench.scramble(jets[-1][0])

    # Thresholds at both ends, features on them and one inside
    tables = random_tables(rng)
    tables.nodes = [[(f, rng.choice((THRESHOLD_MIN, THRESHOLD_MAX))) for f, _ in tree]
                    for tree in tables.nodes]
    await bench.wait_free()
    await bench.load(tables)
    for _ in range(8):
        jets = [([rng.choice((FEATURE_MIN, FEATURE_MIN + 1, FEATURE_MAX - 1, FEATURE_MAX))
                  for _ in range(NUM_FEATURES)], rng.randrange(16)) for _ in range(16)]
        scores = [loader.score(bench.tables, features) for features, _ in jets]
        bench.set_registers(bias=rng.choice((BIAS_MIN, BIAS_MAX, 0)),
                            working_points=working_points_near(rng, scores))
        await bench.burst(jets, spacing_of(rng, len(jets)))
        await bench.scramble(jets[-1][0])
    await bench.drain()
    bench.finish("extremes")


@cocotb.test(timeout_time=2000, timeout_unit="us")
async def trained_forest(dut):
    rng = random.Random(cocotb.RANDOM_SEED + 2)
    tables, _, _, stored = loader.read_cases()
    features = stored["features"].astype(int).tolist()
    bench = Bench(dut, rng)
    await bench.start()
    await bench.idle(2)
    await bench.load(tables)
    bench.set_registers(bias=tables.bias, working_points=tables.working_points)
    for start in range(0, 1600, 16):
        jets = [(features[k], k % 16) for k in range(start, start + 16)]
        await bench.burst(jets, spacing_of(rng, len(jets)))
    await bench.drain()
    bench.finish("trained forest")


async def probe(bench, jet, offset, change):
    """Sends a probe jet and changes one input at offset edges after its sampling edge only.
    Returns the result."""
    await bench.wait_free()
    await bench.idle(RESTORE_MARGIN)
    start = None
    for step in range(offset + 2):
        arguments = change(step - offset)
        if step == 0:
            arguments.update(jet=jet, probe=True)
        edge = await bench.step(**arguments)
        start = start or edge
    await bench.idle(FOREST_LATENCY)
    return start, bench.probed.pop(start)


@cocotb.test(timeout_time=2000, timeout_unit="us")
async def last_reads_under_busy(dut):
    rng = random.Random(cocotb.RANDOM_SEED + 3)
    bench = Bench(dut, rng)
    await bench.start()
    await bench.idle(2)
    tables = random_tables(rng)
    await bench.load(tables)
    jet = random_jet(rng, tables)
    score = loader.score(tables, jet)
    bench.set_registers(bias=tables.bias, working_points=[score, score - 1, score + 1])

    # Changes at one edge only
    def working_point(at):
        return {"override": {"working_points": [score + 1, score - 1, score + 1]}} if at == 0 else {}

    def bias(at):
        return {"override": {"bias": bench.bias - 1}} if at == 0 else {}

    # Edge at which each is read, and busy_o up to it. The tables are left out, because
    # the forest asserts that no table write comes while it is busy.
    reads = {}
    baseline = loader.evaluate(tables, jet)
    for name, change in (("working points", working_point), ("bias", bias)):
        found = []
        for offset in range(FOREST_LATENCY):
            start, got = await probe(bench, jet, offset, change)
            if (got["score"], got["passes"]) == baseline:
                continue
            found.append(offset)
            late = [edge for edge in range(start + 1, start + offset + 1)
                    if not bench.busy_at.get(edge)]
            if late:
                bench.error(f"{name} read {offset} edges after the jet was sampled, but busy_o "
                            f"low at edge {late[0] - start} after it")
        reads[name] = found
        if len(found) != 1:
            bench.error(f"{name} read at {found} edges after the jet was sampled, expected once")
    await bench.drain()
    dut._log.info("edges after the jet at which each input is read: %s", reads)
    bench.finish("last reads")

