import random

import cocotb
import numpy as np

from faults import crc_of
from rjec_model import Config, Engine, FloatModel, L, S, Tables, header_word, jet_word, trailer_word
from tb import Bench

TABLE_SETS = 4
EVENTS_PER_SET = 84                 # 4 x 84 x 64 = 21,504 jets
JETS_PER_EVENT = 64
IDLE_PER_SLOT = 6
SEGMENT_LOG2_MAX = 8.0
TOLERANCE_ABSOLUTE = 2              # 0.5 GeV
TOLERANCE_RELATIVE = 0.002
WITHIN_MIN = 0.999
WORST_SHOWN = 10

SATURATED_BIT = 52
OVERFLOW_BIT = 53


def accuracy_jet(rng):
    """(pt, eta, phi, area, quality), with a few saturated inputs and results near overflow."""
    draw = rng.random()
    if draw < 0.02:
        pt = 0xFFFF
    elif draw < 0.05:
        pt = rng.randint(40000, 0xFFFE)
    elif draw < 0.07:
        pt = rng.randint(0, 3)
    else:
        pt = min(0xFFFE, round(2 ** rng.uniform(0, 16)))
    return pt, rng.randint(-1024, 1023), rng.randrange(1024), rng.randint(0, 160), rng.randrange(256)


def full_slot(rng, number):
    """One 72-cycle slot: header, 64 jets and trailer with six idle cycles placed at random."""
    rho = rng.randint(0, 300)
    header = header_word(rng.randrange(0x1000), number, rho, rng.randrange(256))
    jets = [accuracy_jet(rng) for _ in range(JETS_PER_EVENT)]
    words = [header] + [jet_word(*jet) for jet in jets]
    items = [(word, 0) for word in words] + [(trailer_word(len(jets), crc_of(words)), 1)]
    for _ in range(IDLE_PER_SLOT):
        items.insert(rng.randint(0, len(items)), None)
    offsets = [n for n, item in enumerate(items) if item is not None and item[0] >> 62 == 0b01]
    return items, [(offset, jet, rho) for offset, jet in zip(offsets, jets)]


def compare_set(tables, sent, beats, pileup, residual, rho_limit):
    """Per jet: design pt_out, model pt_out and float value, with the inputs and datapath indexes."""
    engine = Engine(tables, Config(rho_limit=rho_limit), pileup=pileup, residual=residual)
    floats = FloatModel(tables, pileup=pileup, residual=residual)
    rows = []
    for edge, (pt, eta, phi, area, quality), rho in sent:
        tdata = beats.get(edge + L)
        model = engine.correct(pt, eta, phi, area, rho, quality)
        rows.append({"pt": pt, "eta": eta, "area": area, "rho": min(rho, rho_limit), "bin": model["bin"],
                     "seg": model["seg"], "model": model["pt_out"], "edge": edge,
                     "design": None if tdata is None else tdata & 0xFFFF,
                     "saturated": None if tdata is None else bool(tdata >> SATURATED_BIT & 1),
                     "overflow": None if tdata is None else bool(tdata >> OVERFLOW_BIT & 1)})
    usable = [row for row in rows if row["pt"] != 0xFFFF]
    values = floats.corrected_pt(np.array([row["pt"] for row in usable], dtype=float),
                                 np.array([row["eta"] for row in usable], dtype=float),
                                 np.array([row["area"] for row in usable], dtype=float),
                                 np.array([row["rho"] for row in usable], dtype=float))
    for row, value in zip(usable, values):
        row["float"] = float(value)
    return rows


@cocotb.test()
async def random_tables_against_float(dut):
    rng = random.Random(cocotb.RANDOM_SEED)
    bench = await Bench.create(dut, budget=TABLE_SETS * (16000 + 72 * EVENTS_PER_SET) + 20000)
    config = Config()
    await bench.configure(config)
    problems, rows = [], []

    # TABLE SETS
    number = 1
    for table_set in range(TABLE_SETS):
        tables = Tables.random(rng, max_segment_log2=SEGMENT_LOG2_MAX)
        if table_set:
            await bench.set_mode(False)
            await bench.wait_config_active()
        await bench.load_tables(tables)
        await bench.set_mode(True)

        items, sent = [], []
        for _ in range(EVENTS_PER_SET):
            slot, jets = full_slot(rng, number)
            sent += [(len(items) + offset, jet, rho) for offset, jet, rho in jets]
            items += slot
            number += 1
        start = await bench.play(items)
        await bench.cycles(S + 10)
        beats = {beat[0]: beat[1] for beat in bench.record.jets if not beat[3]}
        set_rows = compare_set(tables, [(start + offset, jet, rho) for offset, jet, rho in sent], beats,
                               bool(bench.pileup), bool(bench.residual), config.rho_limit)
        for row in set_rows:
            row["set"] = table_set
        rows += set_rows
        bench.log.info("table set %d: %d jets sent", table_set, len(sent))

    # BIT-EXACT
    missing = [row for row in rows if row["design"] is None]
    differ = [row for row in rows if row["design"] is not None and row["design"] != row["model"]]
    if missing:
        problems.append(f"{len(missing)} jets have no output beat, first sampled at edge {missing[0]['edge']}")
    for row in differ[:10]:
        problems.append(f"pt_out {row['design']}, model {row['model']} for pt {row['pt']} eta {row['eta']} "
                        f"area {row['area']} rho {row['rho']} (table set {row['set']}, bin {row['bin']}, "
                        f"segment {row['seg']})")
    bench.log.info("bit-exact with the fixed-point model: %d of %d jets", len(rows) - len(missing) - len(differ),
                   len(rows))

    # FLOAT MODEL
    saturated = [row for row in rows if row["pt"] == 0xFFFF or row["saturated"]]
    overflowed = [row for row in rows if row["overflow"] and row["pt"] != 0xFFFF]
    compared = [row for row in rows if not row["saturated"] and not row["overflow"] and "float" in row
                and row["design"] is not None]
    for row in compared:
        row["error"] = abs(row["design"] - row["float"])
        row["ratio"] = row["error"] / (TOLERANCE_ABSOLUTE + TOLERANCE_RELATIVE * row["float"])
    within = sum(1 for row in compared if row["ratio"] <= 1) / max(len(compared), 1)
    bench.log.info("float comparison excludes %d saturated inputs and %d overflowed results; "
                   "both are still bit-exact checked above", len(saturated), len(overflowed))
    bench.log.info("%d jets compared with the float model, %.4f%% within 2 + 0.002 x float (minimum %.1f%%)",
                   len(compared), 100 * within, 100 * WITHIN_MIN)
    ratios = sorted(row["ratio"] for row in compared)
    if ratios:
        high = [row for row in compared if row["float"] >= 1000]
        relative = max((row["error"] / row["float"] for row in high), default=0.0)
        bench.log.info("error at the 99.9th percentile %.0f%% of tolerance; largest relative error above "
                       "250 GeV %.4f%% over %d jets", 100 * ratios[int(0.999 * (len(ratios) - 1))],
                       100 * relative, len(high))
    bench.log.info("worst cases:")
    for row in sorted(compared, key=lambda row: row["ratio"], reverse=True)[:WORST_SHOWN]:
        bench.log.info("  pt %5d eta %5d area %3d rho %3d bin %2d seg %d: design %5d float %10.3f "
                       "error %7.3f (%3.0f%% of tolerance, table set %d)", row["pt"], row["eta"], row["area"],
                       row["rho"], row["bin"], row["seg"], row["design"], row["float"], row["error"],
                       100 * row["ratio"], row["set"])
    if len(rows) < 20000:
        problems.append(f"only {len(rows)} jets sent")
    if within < WITHIN_MIN:
        problems.append(f"{100 * within:.4f}% of jets within tolerance, below {100 * WITHIN_MIN:.1f}%")

    # MODEL
    try:
        bench.check()
    except AssertionError as error:
        problems.append(f"model comparison: {error}")
    for line in problems:
        bench.log.error(line)
    assert not problems, f"{len(problems)} problems, first: {problems[0]}"
