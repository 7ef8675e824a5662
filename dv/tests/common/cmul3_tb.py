"""olm_cmul3 against exact integer complex products."""

import os
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly

A_W = int(os.environ.get("CMUL_AW", "16"))
B_W = int(os.environ.get("CMUL_BW", "16"))
P_W = A_W + B_W + 1
LATENCY = 4


def signed(value, width):
    value &= (1 << width) - 1
    return value - (1 << width) if value >> (width - 1) else value


def extremes(width):
    low, high = -(1 << (width - 1)), (1 << (width - 1)) - 1
    return [low, low + 1, -1, 0, 1, high - 1, high]


def operands(rng, count):
    corner = [(ar, ai, br, bi) for ar in extremes(A_W)[::3] for ai in extremes(A_W)[::3]
              for br in extremes(B_W)[::3] for bi in extremes(B_W)[::3]]
    rand = [(signed(rng.getrandbits(A_W), A_W), signed(rng.getrandbits(A_W), A_W),
             signed(rng.getrandbits(B_W), B_W), signed(rng.getrandbits(B_W), B_W))
            for _ in range(count)]
    return corner + rand


@cocotb.test()
async def products(dut):
    """Each product appears after four enabled clock edges, and a low en holds the pipeline."""
    rng = random.Random(5)
    Clock(dut.clk, 10, unit="ns").start()
    inputs = operands(rng, 3000)
    expected = [(a_re * b_re - a_im * b_im, a_re * b_im + a_im * b_re)
                for a_re, a_im, b_re, b_im in inputs]
    enabled = 0
    checked = 0
    await FallingEdge(dut.clk)
    while enabled < len(inputs):
        en = int(rng.random() < 0.8)
        a_re, a_im, b_re, b_im = (inputs[enabled] if en else
                                  [signed(rng.getrandbits(A_W), A_W)] * 2
                                  + [signed(rng.getrandbits(B_W), B_W)] * 2)
        dut.en.value = en
        dut.a_re.value = a_re
        dut.a_im.value = a_im
        dut.b_re.value = b_re
        dut.b_im.value = b_im
        await ReadOnly()
        if enabled >= LATENCY:
            want = expected[enabled - LATENCY]
            got = (signed(int(dut.p_re.value), P_W), signed(int(dut.p_im.value), P_W))
            assert got == want, f"product {enabled - LATENCY}: got {got}, expected {want}"
            checked += 1
        enabled += en
        await FallingEdge(dut.clk)
    assert checked > len(inputs)
