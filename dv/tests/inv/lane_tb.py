"""olm_inv_lane against the fused multiply-add of the model, with the rounding corners."""

import random
import sys
from collections import deque
from pathlib import Path

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "model"))

from olm_model import inv

MANT_W = inv.MANT_W
EXP_W = 9
LATENCY = 7
TOP = (1 << (MANT_W - 1)) - 1
QUARTER = 1 << (MANT_W - 2)


def pack(value):
    re, im, e = value
    mask = (1 << MANT_W) - 1
    return ((e & ((1 << EXP_W) - 1)) << (2 * MANT_W)) | ((im & mask) << MANT_W) | (re & mask)


def unpack(word):
    def signed(x, width):
        return x - (1 << width) if x >> (width - 1) else x

    mask = (1 << MANT_W) - 1
    return (signed(word & mask, MANT_W), signed((word >> MANT_W) & mask, MANT_W),
            signed(word >> (2 * MANT_W), EXP_W))


def random_value(rng, low=-60, high=40):
    """A normalized value, zero now and then."""
    if rng.random() < 0.03:
        return inv.ZERO
    top = rng.randrange(QUARTER, TOP + 1) * rng.choice((1, -1))
    other = rng.randrange(-TOP, TOP + 1) >> rng.randrange(0, MANT_W)
    re, im = (top, other) if rng.random() < 0.5 else (other, top)
    return inv.normalize(re, im, rng.randrange(low, high))


def carry_cases(rng):
    """Sums whose rounding reaches 2^23, or leaves -2^22 on top, at several exponents."""
    cases = []
    for e_a in (0, -37, 57, inv.E_MAX - 1, inv.E_MAX, inv.E_MIN + 30):
        half = (QUARTER, 0, e_a - 22)
        low = (QUARTER, 0, -23)
        quarter = (QUARTER, 0, -24)
        cases += [
            ((TOP, 0, e_a), half, low),
            ((0, TOP, e_a), half, (0, QUARTER, -23)),
            ((TOP, TOP, e_a), half, (QUARTER, QUARTER, -23)),
            ((TOP, -TOP, e_a), half, low),
            ((-QUARTER - 1, 0, e_a), half, (3 * QUARTER // 2, 0, -23)),
            ((TOP, 5, e_a), half, quarter),
            ((TOP - 1, 0, e_a), half, low),
        ]
    for _ in range(200):
        e_a = rng.randrange(-80, 80)
        a = (rng.choice((TOP, TOP - 1, -TOP - 1, -QUARTER - 1)), rng.randrange(-TOP, TOP + 1), e_a)
        b = (rng.randrange(QUARTER, TOP + 1), rng.randrange(-TOP, TOP + 1), -24)
        c = (QUARTER, rng.randrange(-QUARTER, QUARTER), e_a - 22 + rng.randrange(-2, 2))
        cases.append((a, c, b))
    return cases


@cocotb.test()
async def test_lane_fma(dut):
    """Random operands and rounding corners: y equals F(a, c, b) of the model bit for bit."""
    cocotb.start_soon(Clock(dut.clk, 2, unit="ns").start())
    rng = random.Random(31)

    stimuli = carry_cases(rng)
    for _ in range(3000):
        stimuli.append((random_value(rng), random_value(rng), random_value(rng, -40, 20)))
    for _ in range(300):
        stimuli.append((random_value(rng, inv.E_MAX - 30, inv.E_MAX + 1),
                        random_value(rng, 40, 80), random_value(rng, 40, 80)))
        stimuli.append((random_value(rng, inv.E_MIN, inv.E_MIN + 30),
                        random_value(rng, -90, -60), random_value(rng, -90, -60)))

    # the corners must be reached by the model itself
    assert inv.multiply_add((TOP, 0, 0), (QUARTER, 0, -22), (QUARTER, 0, -23)) == (QUARTER, 0, 1)
    assert inv.multiply_add((TOP, 0, inv.E_MAX), (QUARTER, 0, inv.E_MAX - 22),
                            (QUARTER, 0, -23)) == (TOP, 0, inv.E_MAX)
    assert inv.multiply_add((-QUARTER - 1, 0, 0), (QUARTER, 0, -22),
                            (3 * QUARTER // 2, 0, -23)) == (-QUARTER, 0, 0)

    expected = deque()
    carried = 0
    checked = 0
    for cycle in range(len(stimuli) + LATENCY + 1):
        await FallingEdge(dut.clk)
        if cycle < len(stimuli):
            a, c, b = stimuli[cycle]
            dut.a.value = pack(a)
            dut.c.value = pack(c)
            dut.b.value = pack(b)
            want = inv.multiply_add(a, c, b)
            expected.append((a, c, b, want))
            carried += want != a and abs(want[0]) == QUARTER and want[2] > a[2]
        await ReadOnly()
        if cycle >= LATENCY and expected:
            a, c, b, want = expected.popleft()
            got = unpack(int(dut.y.value))
            assert got == want, f"F({a}, {c}, {b}): lane {got}, model {want}"
            checked += 1
    dut._log.info("%d results checked, %d with a carry into the exponent", checked, carried)
    assert checked == len(stimuli)
    assert carried >= 20, f"only {carried} carries reached"
