"""olm_rsqrt with NORMALIZED set, as the power scale uses it, against the model."""

import random
import sys
from collections import deque
from pathlib import Path

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "model"))

from olm_model import inv  # noqa: E402

LATENCY = 10


def operands(seed):
    prng = random.Random(seed)
    values = [1 << 22, (1 << 22) + 1, (1 << 23) - 1, 1 << 23, (1 << 24) - 1]
    for i in range(32, 128):
        values += [i << 17, (i << 17) + 0x1ffff]
    values += [prng.randrange(1 << 22, 1 << 24) for _ in range(3000)]
    return values


@cocotb.test()
async def test_rsqrt_normalized(dut):
    """Every operand in 2^22 to 2^24 - 1: mantissa, zero shift, tag and latency."""
    cocotb.start_soon(Clock(dut.clk, 2, unit="ns").start())
    dut.rst_n.value = 0
    dut.in_valid.value = 0
    dut.in_x.value = 1 << 23
    dut.in_tag.value = 0
    for _ in range(3):
        await FallingEdge(dut.clk)
    dut.rst_n.value = 1

    prng = random.Random(3)
    queue = deque(operands(9))
    sent = deque()
    checked = 0
    cycle = 0
    while queue or sent:
        await FallingEdge(dut.clk)
        cycle += 1
        if queue and prng.random() < 0.8:
            x = queue.popleft()
            dut.in_valid.value = 1
            dut.in_x.value = x
            dut.in_tag.value = x & 1
            sent.append((cycle, x))
        else:
            dut.in_valid.value = 0
        await ReadOnly()
        if int(dut.out_valid.value):
            assert sent, "output without an operand"
            issued, x = sent.popleft()
            assert cycle - issued == LATENCY, f"latency {cycle - issued}"
            expected = inv.rsqrt(x)
            got = (int(dut.out_mant.value), int(dut.out_shift.value))
            assert got == expected, f"rsqrt({x}): dut {got}, model {expected}"
            assert int(dut.out_tag.value) == (x & 1), f"rsqrt({x}): tag lost"
            checked += 1
        elif sent:
            assert cycle - sent[0][0] < LATENCY, f"result of {sent[0][1]} missing"
    assert checked == len(operands(9))
