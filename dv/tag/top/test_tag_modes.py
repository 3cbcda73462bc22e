import random

import cocotb

from tag.model.forest import leaf_address, node_address, node_register
from tag.model.reference import CONFIG_BOUND, TIMEOUT_AGE
from tag.top.tag_stimulus import REG, EventSource, Forest, event_words, jet_words
from tag.top.tag_tb import TagBench

POLL_LIMIT = 80


async def poll_config_active(bench):
    """Reads STATUS until CONFIG_ACTIVE is set. Returns the access edge of that read."""
    for _ in range(POLL_LIMIT):
        transfer = await bench.access(REG["STATUS"])
        if transfer.prdata & 1:
            return transfer.access
    raise AssertionError(f"CONFIG_ACTIVE still clear after {POLL_LIMIT} reads")


async def refused_configuration(bench, rng):
    """Writes and reads of a node, a leaf, BIAS and a working point, all of which must end with
    PSLVERR while CONFIG_ACTIVE is clear. The model checks the answers."""
    tree = rng.randrange(64)
    await bench.access(node_address(tree, rng.randrange(15)), write=True,
                       data=node_register(rng.randrange(16), rng.randint(-100, 100)))
    await bench.access(leaf_address(tree, rng.randrange(16)), write=True, data=rng.getrandbits(12))
    await bench.access(REG["BIAS"], write=True, data=rng.getrandbits(18))
    await bench.access(REG[f"WP{rng.randrange(3)}"], write=True, data=rng.getrandbits(20))
    await bench.access(node_address(tree, 0))
    await bench.access(REG["BIAS"])


def jet_items(source, jets, gaps):
    """Feature words of jets with gaps[k] idle edges after jet k. Returns the items and the
    offsets of every jet's index-3 word."""
    items, ends = [], []
    for k in range(jets):
        items += [(word, 0) for word in jet_words(source.features())]
        ends.append(len(items) - 1)
        items += [None] * gaps[k]
    return items, ends


def rise_bound(result, episode):
    closes = [event.close_edge for event in result.events
              if event.run_mode and event.t_h <= episode.mode_edge and event.close_edge is not None]
    base = max([episode.mode_edge, *closes])
    return base + CONFIG_BOUND


@cocotb.test()
async def mode_zero_between_jets(dut):
    rng = random.Random(3031)
    source = EventSource(rng)
    bench = await TagBench.create(dut, budget=30000)
    await bench.load(Forest.random(rng))

    for gap_jet in (0, 2):
        # RUN-MODE EVENT WITH MODE = 0 WRITTEN BETWEEN TWO JETS
        head = source.head()
        gaps = [1] * 4
        gaps[gap_jet] = 12
        body, ends = jet_items(source, 4, gaps)
        words = [word for word in body if word is not None]
        trailer = event_words(head, [w for w, _ in words])[-1]
        items = [(head, 0)] + body + [None] * 20 + [trailer]
        start = bench.next_edge() + 2
        player = bench.play_soon(items, start)
        write_edge = start + 1 + ends[gap_jet] + 4
        transfer = await bench.access(REG["CONTROL"], write=True, data=0, setup=write_edge - 1)
        assert transfer.access == write_edge

        # CONFIGURATION REFUSED UNTIL CONFIG_ACTIVE IS READ AS SET
        await refused_configuration(bench, rng)
        await player
        rise = await poll_config_active(bench)
        bench.log.info("MODE = 0 at edge %d, trailer at edge %d, CONFIG_ACTIVE read set at edge %d",
                       write_edge, start + len(items) - 1, rise)

        # NEW TABLES FOR THE NEXT ROUND
        await bench.load(Forest.random(rng))

    await bench.play([(word, last) for word, last in source.complete(5)])
    result = await bench.finish()
    for episode in result.episodes:
        assert episode.rise is not None and episode.rise <= rise_bound(result, episode)


@cocotb.test()
async def mode_zero_after_fourth_word(dut):
    """MODE = 0 written at the edge right after a jet's fourth word, while the jet waits in the
    assembler, then once more at the edge right after the last jet, with the trailer later."""
    rng = random.Random(3032)
    source = EventSource(rng)
    bench = await TagBench.create(dut, budget=40000)
    await bench.load(Forest.random(rng))

    for case in range(4):
        jets = rng.randint(1, 6)
        target = rng.randrange(jets) if case % 2 == 0 else jets - 1
        head = source.head()
        body, ends = jet_items(source, jets, [rng.choice((0, 0, 1, 5)) for _ in range(jets)])
        words = [word for word in body if word is not None]
        trailer = event_words(head, [w for w, _ in words])[-1]
        items = [(head, 0)] + body + [None] * rng.randint(2, 20) + [trailer]
        start = bench.next_edge() + 2
        player = bench.play_soon(items, start)
        write_edge = start + 1 + ends[target] + 1
        transfer = await bench.access(REG["CONTROL"], write=True, data=0, setup=write_edge - 1)
        assert transfer.access == write_edge
        await refused_configuration(bench, rng)
        await player
        await poll_config_active(bench)
        await bench.load(Forest.random(rng))

    result = await bench.finish()
    assert len(result.complete_events()) == 4
    assert all(event.run_mode for event in result.complete_events())


@cocotb.test()
async def mode_one_mid_event(dut):
    """An event whose header came in configuration mode stays so when MODE = 1 is written inside
    it: header and a trailer with count 0 and bit 43 leave. The next event is scored."""
    rng = random.Random(3033)
    source = EventSource(rng)
    bench = await TagBench.create(dut, budget=20000)
    await bench.load(Forest.random(rng), mode=False)

    for case in range(3):
        words = source.complete(rng.randint(2, 10))
        items = [words[0]] + [None] * 3 + words[1:]
        start = bench.next_edge() + 2
        player = bench.play_soon(items, start)
        write_edge = start + rng.randint(1, len(items) - 1)
        await bench.access(REG["CONTROL"], write=True, data=1, setup=write_edge - 1)
        await player
        await bench.play(source.complete(rng.randint(1, 4)))
        await bench.play([None] * 30)
        await bench.access(REG["CONTROL"], write=True, data=0)
        await poll_config_active(bench)

    result = await bench.finish()
    modes = [event.run_mode for event in result.complete_events()]
    assert modes == [False, True] * 3, f"modes {modes}"
    for event in result.complete_events()[::2]:
        trailer = event.words[-1][1]
        assert len(event.words) == 2 and (trailer >> 43) & 1 and (trailer >> 32) & 0x7F == 0


@cocotb.test()
async def config_active_bound(dut):
    """CONFIG_ACTIVE read every transfer after MODE = 0: with no event, behind an event closed by
    its trailer, behind a run-mode event closed by the timeout at age 72, and not at all when
    MODE = 1 comes back first."""
    rng = random.Random(3034)
    source = EventSource(rng)
    bench = await TagBench.create(dut, budget=20000)
    await bench.load(Forest.random(rng))

    # NO EVENT
    await bench.access(REG["CONTROL"], write=True, data=0)
    await poll_config_active(bench)
    await bench.access(REG["CONTROL"], write=True, data=1)

    # CLOSED BY ITS TRAILER, THE LAST JET JUST BEFORE IT
    words = source.complete(8)
    start = bench.next_edge() + 2
    player = bench.play_soon(words, start)
    await bench.access(REG["CONTROL"], write=True, data=0, setup=start + 10)
    await poll_config_active(bench)
    await player
    await bench.access(REG["CONTROL"], write=True, data=1)

    # CLOSED BY THE TIMEOUT INSIDE A JET
    words = source.event(3) + jet_words(source.features())[:2]
    items = [(word, 0) for word in words]
    start = bench.next_edge() + 2
    player = bench.play_soon(items, start)
    await bench.access(REG["CONTROL"], write=True, data=0, setup=start + 5)
    rise = await poll_config_active(bench)
    assert rise - 1 > start + TIMEOUT_AGE, f"CONFIG_ACTIVE read set at edge {rise}, the event of edge " \
                                           f"{start} was open until edge {start + TIMEOUT_AGE}"
    await player

    # MODE = 1 AGAIN BEFORE THE RISE
    await bench.access(REG["CONTROL"], write=True, data=1)
    words = source.complete(4)
    start = bench.next_edge() + 2
    player = bench.play_soon(words, start)
    await bench.access(REG["CONTROL"], write=True, data=0, setup=start + 2)
    await bench.access(REG["CONTROL"], write=True, data=1)
    for _ in range(30):
        transfer = await bench.access(REG["STATUS"])
        assert transfer.prdata & 1 == 0, f"CONFIG_ACTIVE set in run mode at edge {transfer.access}"
    await player

    result = await bench.finish()
    done = [episode for episode in result.episodes if episode.rise is not None]
    assert len(done) == 3 and len(result.episodes) == 4
    for episode in done:
        assert episode.rise <= rise_bound(result, episode)
    bench.log.info("CONFIG_ACTIVE rise windows: %s",
                   [(e.mode_edge, e.low, e.rise, rise_bound(result, e)) for e in done])


@cocotb.test()
async def configuration_races_the_last_jet(dut):
    """BIAS and working-point writes tried on every transfer from MODE = 0 on. The first one
    accepted must come after the last jet's compare, so every result still has the old values,
    also when the trailer follows the last jet's fourth word at once."""
    rng = random.Random(3035)
    source = EventSource(rng)
    bench = await TagBench.create(dut, budget=60000)
    await bench.load(Forest.random(rng))

    accepted_at = []
    for case in range(6):
        jets = rng.randint(1, 16)
        head = source.head()
        body, _ = jet_items(source, jets, [0] * jets)
        trailer = event_words(head, [w for w, _ in body])[-1]
        items = [(head, 0)] + body + [None] * (case % 3) * 2 + [trailer]
        start = bench.next_edge() + 2
        player = bench.play_soon(items, start)
        await bench.access(REG["CONTROL"], write=True, data=0, setup=start + rng.randint(0, 3))

        targets = ["BIAS", "WP0", "WP1", "WP2"]
        accepted = 0
        for attempt in range(60):
            name = targets[attempt % 4]
            value = rng.choice((0x1FFFF, 0x20000)) if name == "BIAS" else rng.choice((0x7FFFF, 0x80000))
            transfer = await bench.access(REG[name], write=True, data=value)
            if not transfer.pslverr:
                if not accepted:
                    accepted_at.append(transfer.access - (start + len(items) - 1))
                accepted += 1
                if accepted == 4:
                    break
        assert accepted == 4, "configuration writes refused long after the event closed"
        await player
        await bench.load(Forest.random(rng))

    result = await bench.finish()
    assert len(result.complete_events()) == 6
    bench.log.info("first accepted configuration write, edges after the trailer: %s", accepted_at)


@cocotb.test()
async def mode_zero_at_a_header(dut):
    """MODE = 0 taking effect one edge before a header, at its edge, and one and two edges after
    it. Only the first event is in configuration mode. CONFIG_ACTIVE stays clear while a run-mode
    event is open, which STATUS reads and BIAS writes inside the event check."""
    rng = random.Random(3036)
    source = EventSource(rng)
    bench = await TagBench.create(dut, budget=50000)
    await bench.load(Forest.random(rng))

    offsets = (-1, 0, 1, 2) * 2
    for offset in offsets:
        words = source.complete(rng.randint(3, 8))
        items = [words[0]] + [None] * 3 + words[1:-1] + [None] * 10 + [words[-1]]
        start = bench.next_edge() + 4
        player = bench.play_soon(items, start)
        await bench.access(REG["CONTROL"], write=True, data=0, setup=start + offset - 1)
        while bench.next_edge() < start + len(items) - 4:
            await bench.access(REG["STATUS"])
            await bench.access(REG["BIAS"], write=True, data=rng.getrandbits(18))
        await player
        await poll_config_active(bench)
        await bench.access(REG["CONTROL"], write=True, data=1)

    result = await bench.finish()
    modes = [event.run_mode for event in result.complete_events()]
    assert modes == [offset >= 0 for offset in offsets], f"modes {modes}"
