"""olm_recip and olm_rsqrt against the model, one operand per cycle."""

import os
import random
import sys
from collections import deque
from pathlib import Path

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "model"))

try:
    from olm_model import inv as inv_model
except ImportError as error:
    raise AssertionError(f"the reference model olm_model.inv is missing: {error}") from error

LATENCY = {"recip": 9, "recip_normalized": 8, "rsqrt": 11}


def operands(seed):
    prng = random.Random(seed)
    values = [1, 2, 3, (1 << 24) - 1, (1 << 23), (1 << 23) - 1, (1 << 22), (1 << 22) + 1]
    values += [1 << b for b in range(24)] + [(1 << b) - 1 for b in range(2, 25)]
    # edges of every seed interval
    for i in range(128):
        values += [(1 << 23) + (i << 16), (1 << 23) + (i << 16) + 0xffff]
        values += [(i << 17), (i << 17) + 0x1ffff]
    values += [prng.randrange(1, 1 << 24) for _ in range(3000)]
    values += [prng.randrange(1, 1 << prng.randrange(1, 25)) for _ in range(1000)]
    return [v for v in values if 1 <= v < (1 << 24)]


@cocotb.test()
async def test_unit(dut):
    """Every operand against the model, tags carried, fixed latency."""
    unit = os.environ["RECIP_UNIT"]
    function = inv_model.rsqrt if unit == "rsqrt" else inv_model.recip
    values = operands(7)
    if unit == "recip_normalized":
        values = [v for v in values if v >> 23]
    cocotb.start_soon(Clock(dut.clk, 2, unit="ns").start())
    dut.rst_n.value = 0
    dut.in_valid.value = 0
    dut.in_x.value = 0
    dut.in_tag.value = 0
    for _ in range(3):
        await FallingEdge(dut.clk)
    dut.rst_n.value = 1

    prng = random.Random(5)
    queue = deque(values)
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
            assert cycle - issued == LATENCY[unit], f"{unit} latency {cycle - issued}"
            mant, shift = function(x)
            got = (int(dut.out_mant.value), int(dut.out_shift.value))
            assert got == (mant, shift), f"{unit}({x}): dut {got}, model {(mant, shift)}"
            assert int(dut.out_tag.value) == (x & 1), f"{unit}({x}): tag lost"
            checked += 1
        elif sent:
            assert cycle - sent[0][0] < LATENCY[unit], f"{unit} result of {sent[0][1]} missing"
    dut._log.info("%s: %d operands checked", unit, checked)
    assert checked > (1800 if unit == "recip_normalized" else 4000)
