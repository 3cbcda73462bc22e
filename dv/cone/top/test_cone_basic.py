import random

import cocotb

from cone.top.cone_stimulus import (CHARGED_HADRON, JET, PHOTON, TAU, TAU_END, EventSource,
                                    candidate, crc32, event_words, header, place, trailer)
from cone.top.cone_tb import LATENCY, REG, RESET_VALUES, ConeBench


@cocotb.test()
async def identity_and_reset_values(dut):
    bench = await ConeBench.create(dut, budget=2000)

    assert await bench.read(REG["ID"]) == 0x434F4E45
    assert await bench.read(REG["VERSION"]) == 0x00010000
    latency = await bench.read(REG["LATENCY"])
    assert (latency & 0xFF, latency >> 8 & 0xFF, latency >> 16) == (150, 150, 66), f"LATENCY 0x{latency:08x}"

    for name, addr in REG.items():
        value = await bench.read(addr)
        assert value == RESET_VALUES[name], f"{name} reads 0x{value:08x} after reset"

    await bench.finish(drain=False)


@cocotb.test()
async def clean_events(dut):
    rng = random.Random(101)
    bench = await ConeBench.create(dut, budget=4000)
    source = EventSource(rng)

    # ONE CANDIDATE, RECORDS BUILT BY HAND
    head = header(bx=0x123, number=7, rho=40, vertices=3)
    single = event_words(head, [candidate(100, eta=10, phi=20, pid=CHARGED_HADRON)])

    # TWO SEPARATE GROUPS AND A PHOTON
    pair = event_words(header(bx=0x124, number=8), [
        candidate(400, eta=-300, phi=500), candidate(60, eta=-290, phi=505, pid=PHOTON),
        candidate(300, eta=300, phi=100), candidate(30, eta=310, phi=98),
        candidate(5, eta=0, phi=0),
    ])

    events = [single, pair, source.event(30), source.event(64), source.event(0)]
    items = []
    for words in events:
        items += place(words, rng)
    start = await bench.play(items)
    await bench.drain()

    jet_by_edge = {edge: (tdata, tuser, tlast) for edge, tdata, tuser, tlast in bench.jet_words}
    tau_by_edge = {edge: (tdata, tuser, tlast) for edge, tdata, tuser, tlast in bench.tau_words}
    t_h = start + items.index(single[0])
    jet = JET.pack(pt=100, eta=10, phi=20, members=1, area=32)
    expected_jets = [(head, 0x123, 0), (jet, 0x123, 0), (trailer(1, crc32([head, jet])), 0x123, 1)]
    seen_jets = [jet_by_edge.get(t_h + LATENCY + n) for n in range(3)]
    assert seen_jets == expected_jets, f"jet record of the single candidate: {seen_jets}"
    tau = TAU.pack(pt=100, eta=10, phi=20, charged=1)
    end = TAU_END.pack(bx=0x123, number=7, received=1, jets=1, taus=1)
    seen_taus = [tau_by_edge.get(t_h + LATENCY + n) for n in range(2)]
    assert seen_taus == [(tau, 0x123, 0), (end, 0x123, 1)], f"tau record of the single candidate: {seen_taus}"

    result = await bench.finish(drain=False)
    assert [event["fate"] for event in result.events] == ["searched"] * len(events)
    assert sum(tlast for *_, tlast in bench.jet_words) == len(events)
    assert sum(tlast for *_, tlast in bench.tau_words) == len(events)
