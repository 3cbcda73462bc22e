import random

import cocotb

from rjec_model import Tables, classify
from stimulus import SLOT, EventSource, random_config, slot_items
from tb import Bench, REGS

EVENTS = 300
JET_LATENCY_MAX = 48
SUMMARY_AFTER_JET_MAX = 8
SUMMARY_AFTER_LAST_JET_MAX = 16


def measure(record):
    """Pairs every input jet with its output beat, in order, and every closing word with its summary."""
    jets_in, closes, last_jet = [], [], []
    for edge in sorted(record.inputs):
        data, last = record.inputs[edge]
        kind = classify(data, last)
        if kind == "jet":
            jets_in.append(edge)
        elif kind == "trailer":
            closes.append(edge)
            last_jet.append(jets_in[-1] if jets_in else None)
    jets_out = [beat[0] for beat in record.jets if not beat[3]]
    ends_out = [beat[0] for beat in record.jets if beat[3]]
    summaries = [beat[0] for beat in record.summaries]
    return jets_in, jets_out, closes, ends_out, summaries


@cocotb.test()
async def back_to_back_full_slots(dut):
    rng = random.Random(2)
    bench = await Bench.create(dut, budget=EVENTS * SLOT + 20000)
    tables = Tables.random(rng)
    await bench.load_tables(tables)
    await bench.configure(random_config(rng))
    await bench.set_mode(True)
    latency = await bench.read(REGS.LATENCY)

    # The first slots place the idle cycles on purpose: before the header, after the header, in
    # the middle, all before the trailer, and split around the last jet.
    source = EventSource(rng, tables)
    placements = [[0] * 6, [1] * 6, [33] * 6, [65] * 6, [64] * 3 + [65] * 3, [0, 1, 2, 63, 64, 65]]
    items = []
    for n in range(EVENTS):
        before = placements[n] if n < len(placements) else None
        items += slot_items(source.event(64), rng, before=before)
    assert len(items) == EVENTS * SLOT
    await bench.play(items)
    await bench.idle()
    bench.check()

    # LATENCY FROM THE PORTS
    jets_in, jets_out, closes, ends_out, summaries = measure(bench.record)
    assert len(jets_in) == 64 * EVENTS and len(closes) == EVENTS
    assert len(jets_out) == len(jets_in), f"{len(jets_in)} jets in, {len(jets_out)} out"
    assert len(ends_out) == len(summaries) == EVENTS, f"{len(ends_out)} end beats, {len(summaries)} summaries"
    jet_latency = {out - entered for entered, out in zip(jets_in, jets_out)}
    end_latency = {out - closed for closed, out in zip(closes, ends_out)}
    summary_latency = {out - closed for closed, out in zip(closes, summaries)}
    assert len(jet_latency) == 1, f"jet latency varies: {sorted(jet_latency)}"
    assert len(summary_latency) == 1, f"summary latency varies: {sorted(summary_latency)}"
    jet_l, summary_s = jet_latency.pop(), summary_latency.pop()
    assert end_latency == {jet_l}, f"end-beat latency {sorted(end_latency)}, jet latency {jet_l}"

    last_out = [jets_out[64 * n + 63] for n in range(EVENTS)]
    gaps = [summary - jet for summary, jet in zip(summaries, last_out)]
    worst = max(range(EVENTS), key=lambda n: gaps[n])
    trailer_gap = closes[worst] - jets_in[64 * worst + 63]
    bench.log.info("measured L = %d, S = %d, S - L = %d, largest summary-after-last-jet gap %d "
                   "(event %d, trailer %d cycles after its last jet)",
                   jet_l, summary_s, summary_s - jet_l, gaps[worst], worst, trailer_gap)

    assert jet_l <= JET_LATENCY_MAX, f"L = {jet_l}"
    assert jet_l == REGS.LATENCY_JET(latency), f"L = {jet_l}, LATENCY reads 0x{latency:x}"
    assert summary_s == REGS.LATENCY_SUM(latency), f"S = {summary_s}, LATENCY reads 0x{latency:x}"
    assert summary_s - jet_l <= SUMMARY_AFTER_JET_MAX, f"S - L = {summary_s - jet_l}"
    assert gaps[worst] <= SUMMARY_AFTER_LAST_JET_MAX, f"summary {gaps[worst]} cycles after the last jet"
