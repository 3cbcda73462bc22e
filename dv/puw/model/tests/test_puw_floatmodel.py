import math
import random
from dataclasses import replace

import pytest

from puw.model import floatmodel
from puw.model.arithmetic import Lane, Registers
from puw.model.events import random_registers, random_stream, register_writes
from puw.model.reference import Inputs, simulate
from puw.model.words import event_words


def decided(candidates, registers=None, inputs=None):
    inputs = inputs or Inputs()
    edge = 0 if registers is None else register_writes(inputs, 0, registers)
    for offset, (word, last) in enumerate(event_words(1, 1, 0, 0, candidates)):
        inputs.put(edge + offset, word, last)
    return simulate(inputs, edge + 400).complete_events()


def test_float_weight_of_one_neighbour():
    registers = Registers()
    lanes = [Lane(0, 0, 40), Lane(0, 20, 100, charged=True, associated=True)]
    real = floatmodel.float_weigh_neutral(lanes, 0, registers)
    distance = math.pi / 2 * 20 / 256
    activity = 100 * 8 / distance
    x = 2.0 * (math.log2(activity) - 10.0) + 0.0625 * (40 - 8)
    assert real["annulus"] == (1,)
    assert real["activity"] == pytest.approx(activity)
    assert real["x"] == pytest.approx(min(8.0, x))
    assert real["w"] == pytest.approx(128 / (1 + math.exp(-min(8.0, x))))


def test_float_g_is_255_at_zero_distance():
    lanes = [Lane(0, 0, 40), Lane(0, 0, 10, charged=True, associated=True)]
    real = floatmodel.float_weigh_neutral(lanes, 0, Registers(rmin2=0))
    assert real["activity"] == pytest.approx(2550)


def test_float_vertex_is_the_fixed_vertex():
    assert floatmodel.float_vertex([]) == (False, 0, 0.0)
    assert floatmodel.float_vertex([(0, 5)]) == (True, 32, 8.0)
    assert floatmodel.float_vertex([(0, 100), (16, 50)]) == (True, 32, 8.0)


def test_differing_neighbour_in_the_band_is_reported_apart():
    # dphi 8 gives b = 13 in the fixed rule (dR2 169) against 157.9 exact, so R02 = 160 splits them
    registers = Registers(r02=160, central_a=512)
    events = decided([{"pt": 40, "eta": 0, "phi": 0, "pid": 3, "z0": 0},
                      {"pt": 50, "eta": 0, "phi": 8, "pid": 0, "z0": 0}], registers)
    comparison = floatmodel.compare(events)
    assert len(comparison.neutrals) == 1
    neutral = comparison.neutrals[0]
    assert neutral["differing"] and neutral["in_band"]
    (neighbour,) = neutral["neighbours"]
    assert neighbour["lane"] == 1 and not neighbour["fixed_inside"]
    assert neighbour["gap"] < 0.1 and neighbour["band"] == pytest.approx(0.5 + 0.0084 * 8)
    assert comparison.fraction == 1.0 and comparison.same_annulus == []


def test_comparison_flags_a_wrong_weight():
    events = decided([{"pt": 40, "eta": 0, "phi": 0, "pid": 3, "z0": 0},
                      {"pt": 50, "eta": 10, "phi": 0, "pid": 0, "z0": 0}])
    entry = events[0].candidates[0]
    entry["weight"] = replace(entry["weight"], w=entry["weight"].w + 20)
    comparison = floatmodel.compare(events)
    assert len(comparison.outside_weight_bound) == 1
    assert comparison.fraction == 0.0 and not comparison.meets_target
    assert "outside the weight bound 1" in comparison.report()


@pytest.mark.parametrize("seed", range(3))
def test_random_events_meet_the_accuracy_target(seed):
    rng = random.Random(seed)
    inputs = Inputs()
    registers = random_registers(rng) if seed else Registers()
    edge = register_writes(inputs, 0, registers)
    stream, placed, end = random_stream(rng, 150, first_edge=edge + 1)
    inputs.transfers = stream.transfers
    events = simulate(inputs, end + 200).complete_events()
    assert len(events) == 150
    comparison = floatmodel.compare(events)
    print(comparison.report())
    assert len(comparison.neutrals) > 3000
    assert comparison.vertex_mismatches == [] and comparison.association_mismatches == []
    assert comparison.outside_distance_band == []
    assert comparison.meets_target
