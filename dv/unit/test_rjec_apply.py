import random
from fractions import Fraction

import cocotb
from cocotb.clock import Clock
from cocotb.handle import Immediate
from cocotb.triggers import FallingEdge, Timer

import packing

LATENCY = 6
PT_SATURATED = 0xFFFF
RESPONSE_MAX = (1 << 20) - 1
OUT_JET = 0b01
OUT_END = 0b11
TIMEOUT_US = 200


def jet(pt, pt_sub, response, residual, rng, **fields):
    values = {
        "pt": pt, "pt_sub": pt_sub, "response": response, "residual": residual,
        "eta": rng.randrange(-1024, 1024), "phi": rng.randrange(1024), "area": rng.randrange(256),
        "quality": rng.randrange(256), "index": rng.randrange(64), "bx": rng.randrange(4096),
        "rho": rng.randrange(4096), "eta_clamped": rng.randrange(2), "bin": rng.randrange(64),
        "sub_zero": rng.randrange(2), "response_clamped": rng.randrange(2),
    }
    values.update(fields)
    values["kind"] = "jet"
    return values


def end(rng, **fields):
    values = {
        "pad": rng.randrange(256), "bx": rng.randrange(4096), "event_number": rng.randrange(1 << 24),
        "rho": rng.randrange(4096), "vertices": rng.randrange(256),
        "jets_received": rng.randrange(128), "jets_forwarded": rng.randrange(65),
        "flags": rng.randrange(128),
    }
    values.update(fields)
    values["kind"] = "end"
    return values


def bubble():
    return {"kind": "bubble"}


def jet_payload(beat, pt):
    return packing.JET_PAYLOAD.pack(
        bx=beat["bx"], rho=beat["rho"], index=beat["index"], eta_clamped=beat["eta_clamped"],
        saturated=int(beat["pt"] == PT_SATURATED), quality=beat["quality"], area=beat["area"],
        phi=beat["phi"], eta=beat["eta"], pt=pt)


def end_payload(beat):
    return packing.END_PAYLOAD.pack(**{k: beat[k] for k in (
        "pad", "bx", "event_number", "rho", "vertices", "jets_received", "jets_forwarded", "flags")})


def encode(beat, rng):
    """Packs a beat. Fields that the unit must ignore get random values."""
    junk = {name: rng.getrandbits(width) for name, (width, _) in packing.BEAT.by_name.items()}
    junk["valid"] = 0
    if beat["kind"] == "bubble":
        return packing.BEAT.pack(**junk)
    junk["valid"] = 1
    if beat["kind"] == "end":
        junk["is_end"] = 1
        junk["payload"] = end_payload(beat)
        return packing.BEAT.pack(**junk)
    junk.update(is_end=0, payload=jet_payload(beat, beat["pt"]), bin=beat["bin"],
                pt_sub=beat["pt_sub"], sub_zero=beat["sub_zero"], response=beat["response"],
                response_clamped=beat["response_clamped"], residual=beat["residual"])
    return packing.BEAT.pack(**junk)


def corrected_pt(pt, pt_sub, response, residual):
    """Returns (pt_out, saturated, overflow). Python's round() on a Fraction rounds half to even."""
    if pt == PT_SATURATED:
        return PT_SATURATED, 1, 0
    rounded = round(Fraction(pt_sub * response * residual, 1 << 30))
    if rounded >= PT_SATURATED:
        return PT_SATURATED, 0, 1
    return rounded, 0, 0


def expected(beat):
    """Returns the outputs (valid, data, user, last, result) for one input beat."""
    if beat["kind"] == "bubble":
        return 0, 0, 0, 0, 0
    if beat["kind"] == "end":
        data = packing.OUT_END_WORD.pack(
            kind=OUT_END, reserved=0, flags=beat["flags"], jets_forwarded=beat["jets_forwarded"],
            jets_received=beat["jets_received"], event_number=beat["event_number"], bx=beat["bx"])
        result = packing.RESULT.pack(valid=1, is_end=1, payload=end_payload(beat), flags=0, bin=0)
        return 1, data, beat["bx"], 1, result
    pt_out, saturated, overflow = corrected_pt(beat["pt"], beat["pt_sub"], beat["response"],
                                               beat["residual"])
    flags = packing.JET_FLAGS.pack(response_clamped=beat["response_clamped"],
                                   sub_zero=beat["sub_zero"], overflow=overflow,
                                   saturated=saturated, eta_clamped=beat["eta_clamped"])
    data = packing.OUT_JET_WORD.pack(
        kind=OUT_JET, bin=beat["bin"], flags=flags, quality=beat["quality"], index=beat["index"],
        phi=beat["phi"], eta=beat["eta"], pt=pt_out)
    result = packing.RESULT.pack(valid=1, is_end=0, payload=jet_payload(beat, pt_out), flags=flags,
                                 bin=beat["bin"])
    return 1, data, beat["bx"], 0, result


def read_outputs(dut):
    return (int(dut.jet_valid_o.value), int(dut.jet_data_o.value), int(dut.jet_user_o.value),
            int(dut.jet_last_o.value), int(dut.result_o.value))


def describe(outputs):
    valid, data, user, last, result = outputs
    return (f"valid={valid} data={data:016x} user={user:03x} last={last} "
            f"result={packing.RESULT.unpack(result)}")


async def start(dut):
    # Reset and clock are set before the first evaluation. A random start can otherwise show the
    # design a clock edge at time 0 with reset high and unreset flops.
    dut.rst_ni.value = Immediate(0)
    dut.clk_i.value = Immediate(0)
    dut.beat_i.value = encode(bubble(), random.Random(0))
    await Timer(1, unit="ns")
    cocotb.start_soon(Clock(dut.clk_i, 2, unit="ns").start())
    for _ in range(4):
        await FallingEdge(dut.clk_i)
        assert read_outputs(dut) == (0, 0, 0, 0, 0), "outputs not idle in reset"
    dut.rst_ni.value = 1


async def run_stream(dut, beats, rng, max_cycles, release=False):
    """Drives one beat per cycle and checks every output against the beat driven LATENCY earlier.

    With release set, reset is released in the cycle of the first beat.
    """
    schedule = list(beats) + [bubble()] * (LATENCY + 2)
    assert len(schedule) <= max_cycles, "stream longer than the cycle watchdog"
    errors = 0
    for slot, beat in enumerate(schedule):
        await FallingEdge(dut.clk_i)
        got = read_outputs(dut)
        want = expected(schedule[slot - LATENCY]) if slot >= LATENCY else expected(bubble())
        if got != want:
            errors += 1
            if errors <= 10:
                dut._log.error(f"slot {slot}: got  {describe(got)}")
                dut._log.error(f"slot {slot}: want {describe(want)}")
        if release and slot == 0:
            dut.rst_ni.value = 1
        dut.beat_i.value = encode(beat, rng)
    assert errors == 0, f"{errors} cycles mismatched"


def exact(pt_sub, response, residual):
    return Fraction(pt_sub * response * residual, 1 << 30)


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def directed_products(dut):
    """Rounding ties, the edge of overflow, zero pt_sub and a saturated input."""
    rng = random.Random(11)
    cases = [
        # exact value, pt_sub, response, residual
        (Fraction(131069, 2), 2473, 868352, 32768),  # 65,534.5 is a tie on even, so no overflow
        (Fraction(65535), 43690, 98304, 16384),  # 65,535.0 exactly
        (None, 35631, 30135, 65535),  # 65,534.89996, the closest to 65,534.9 found
        (Fraction(131067, 2), 2048, 1048536, 32768),  # 65,533.5 is a tie on odd
        (Fraction(1, 2), 1, 32768, 16384),
        (Fraction(3, 2), 3, 32768, 16384),
        (Fraction(5, 2), 5, 32768, 16384),
        (Fraction(7, 2), 7, 32768, 16384),
        (None, 5, 32768, 16385),  # just above the tie 2.5
        (None, 5, 32767, 16384),  # just below the tie 2.5
        (Fraction(5, 2) + Fraction(1, 1 << 30), 7, 126103, 3041),  # only the last bit above
        (Fraction(31, 2) - Fraction(1, 1 << 30), 227, 106103, 691),  # only the last bit below
        (Fraction(11, 4), 11, 16384, 16384),
        (Fraction(9, 4), 9, 16384, 16384),
        (Fraction(0), 0, 65536, 16384),
        (Fraction(0), 0, RESPONSE_MAX, 65535),
        (Fraction(0), 1234, 0, 16384),
        (Fraction(0), 1234, 65536, 0),
        (Fraction(1000), 1000, 65536, 16384),
        (None, 0xFFFE, RESPONSE_MAX, 0xFFFF),
        (Fraction(0xFFFE), 0xFFFE, 65536, 16384),
        (None, 0xFFFE, 65537, 16384),
    ]
    beats = []
    for value, pt_sub, response, residual in cases:
        if value is not None:
            assert exact(pt_sub, response, residual) == value
        beats.append(jet(rng.randrange(0xFFFF), pt_sub, response, residual, rng))
    assert abs(exact(35631, 30135, 65535) - Fraction(655349, 10)) < Fraction(1, 10000)
    assert corrected_pt(0, 2473, 868352, 32768) == (0xFFFE, 0, 0)
    assert corrected_pt(0, 43690, 98304, 16384) == (PT_SATURATED, 0, 1)
    assert corrected_pt(0, 35631, 30135, 65535) == (PT_SATURATED, 0, 1)

    # saturated input, whatever the other operands are
    beats.append(jet(PT_SATURATED, PT_SATURATED, 65536, 16384, rng))
    beats.append(jet(PT_SATURATED, 0, 0, 0, rng))
    beats.append(jet(PT_SATURATED, 100, 65536, 16384, rng, sub_zero=0))
    beats.append(end(rng))
    beats.append(end(rng))
    beats.append(jet(100, 100, 65536, 16384, rng))

    await start(dut)
    await run_stream(dut, beats, rng, max_cycles=200)


def random_jet(rng):
    pt = PT_SATURATED if rng.random() < 0.05 else rng.randrange(PT_SATURATED)
    style = rng.random()
    if style < 0.4:
        pt_sub = rng.randrange(0, 0xFFFF)
        response = rng.randrange(1 << 20)
        residual = rng.randrange(1 << 16)
    elif style < 0.8:
        pt_sub = rng.randrange(0, 8000)
        response = rng.randrange(40000, 110000)
        residual = rng.randrange(12000, 22000)
    else:
        # near full scale, so rounding meets the overflow limit often
        response = rng.randrange(60000, 70000)
        residual = rng.randrange(16000, 17000)
        pt_sub = min(0xFFFE, (0xFFFF << 30) // (response * residual) + rng.randrange(-3, 4))
    return jet(pt, pt_sub, response, residual, rng)


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def random_stream(dut):
    """Random jets, END beats and bubbles, back to back and spread out."""
    rng = random.Random(12)
    beats = []
    for _ in range(4000):
        pick = rng.random()
        if pick < 0.7:
            beats.append(random_jet(rng))
        elif pick < 0.8:
            beats.append(end(rng))
        else:
            beats.append(bubble())
    await start(dut)
    await run_stream(dut, beats, rng, max_cycles=5000)


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def reset_in_traffic(dut):
    """Beats in flight at a reset are lost, and the first cycle after release is a working cycle."""
    rng = random.Random(13)
    await start(dut)
    for _ in range(LATENCY - 2):
        await FallingEdge(dut.clk_i)
        dut.beat_i.value = encode(random_jet(rng), rng)
    await FallingEdge(dut.clk_i)
    dut.rst_ni.value = 0
    dut.beat_i.value = encode(random_jet(rng), rng)
    for _ in range(3):
        await FallingEdge(dut.clk_i)
        assert read_outputs(dut) == (0, 0, 0, 0, 0), "outputs not idle in reset"
        dut.beat_i.value = encode(random_jet(rng), rng)
    beats = [random_jet(rng), end(rng)] + [random_jet(rng) for _ in range(20)]
    await run_stream(dut, beats, rng, max_cycles=100, release=True)
