"""olm_inv against the reference model: channel corner cases, backpressure, rate and latency."""

import os
import random
import sys
from collections import deque
from pathlib import Path

import cocotb
import numpy as np
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "model"))

from olm_model import formats, gram, inv, structs
from olm_model.pkgparse import configuration

try:
    from olm_model.inv import invert
except ImportError as error:
    raise AssertionError(f"the reference model olm_model.inv.invert is missing: {error}") from error

NUM_ANT = structs.NUM_ANT
NUM_LAYER = structs.NUM_LAYER
OCCUPANCY_TARGET = 160
LATENCY_TARGET = 640

# factors of the leading block on ainv_ldl, as the inversion document lays them out
KBEST_LAYERS = min(configuration(os.environ.get("OLM_CFG", "CFG_DEFAULT"))["kbest_layers"],
                   NUM_LAYER)
LDL_MANT_W = 24
LDL_EXP_W = 10
ldl_pivot_t = structs.Struct("ldl_pivot_t", [("exp", LDL_EXP_W), ("mant", LDL_MANT_W)])
ldl_coef_t = structs.Struct("ldl_coef_t", [("exp", LDL_EXP_W), ("im", LDL_MANT_W),
                                           ("re", LDL_MANT_W)])
ldl_t = structs.Struct("ldl_t", [
    ("coef", structs.Array(KBEST_LAYERS * (KBEST_LAYERS - 1) // 2, ldl_coef_t)),
    ("pivot", structs.Array(KBEST_LAYERS, ldl_pivot_t))])
# reconstruction error of L D L^H against the leading block of the input
LDL_ERROR_LIMIT = 1e-5


def val(signal):
    return int(signal.value)


def channel(rng, kind, layers):
    """NUM_ANT x NUM_LAYER integer channel and a noise variance for one corner kind."""
    h = (rng.standard_normal((NUM_ANT, NUM_LAYER))
         + 1j * rng.standard_normal((NUM_ANT, NUM_LAYER))) / np.sqrt(2)
    if kind == "los":
        angles = rng.uniform(-np.pi / 2, np.pi / 2, NUM_LAYER)
        h = np.exp(1j * np.pi * np.outer(np.arange(NUM_ANT), np.sin(angles)))
    if kind in ("colocated", "same"):
        h[:, 1] = h[:, 0] + (0.03 if kind == "colocated" else 0.0) * h[:, 1]
    spread = 20.0 if kind != "equal" else 0.0
    power_db = rng.uniform(-spread, 0.0, NUM_LAYER)
    if kind in ("spread", "colocated"):
        power_db[:2] = [0.0, -spread]
    amplitude = 2000.0 * 10 ** (power_db / 20)
    h = h * amplitude
    h_re = np.clip(np.round(h.real), -32768, 32767).astype(np.int64)
    h_im = np.clip(np.round(h.imag), -32768, 32767).astype(np.int64)
    snr_db = rng.uniform(0.0, 30.0) if kind != "same" else 60.0
    nvar = 2000.0 ** 2 * 10 ** (-snr_db / 10)
    h_re[:, layers:] = rng.integers(-32768, 32768, (NUM_ANT, NUM_LAYER - layers))
    h_im[:, layers:] = rng.integers(-32768, 32768, (NUM_ANT, NUM_LAYER - layers))
    return h_re, h_im, nvar


def hermitian(rng):
    """An arbitrary Hermitian matrix, not positive definite, with every diagonal sign."""
    top = gram.GRAM_W - 1
    a = rng.integers(-(1 << top), 1 << top, (NUM_LAYER, NUM_LAYER)) >> rng.integers(0, 28)
    b = rng.integers(-(1 << top), 1 << top, (NUM_LAYER, NUM_LAYER)) >> rng.integers(0, 28)
    a_re = np.triu(a) + np.triu(a, 1).T
    a_im = np.triu(b, 1) - np.triu(b, 1).T
    a_re[np.diag_indices(NUM_LAYER)] = rng.integers(-(1 << (top - 1)), 1 << top, NUM_LAYER)
    a_re[min(3, NUM_LAYER - 1), min(3, NUM_LAYER - 1)] = 0
    return a_re.astype(np.int64), a_im.astype(np.int64)


def make_job(rng, serial, kind, layers, pivot_thr):
    if kind == "hermitian":
        a_re, a_im = hermitian(rng)
    else:
        h_re, h_im, nvar = channel(rng, kind, layers)
        a_re, a_im, _ = gram.gram(h_re, h_im, layers, formats.ufloat16_encode(nvar))
    rob = serial % 16
    b_re, b_im, rexp, mask = invert(a_re, a_im, layers, pivot_thr)
    return dict(serial=serial, rob=rob, kind=kind, layers=layers, a_re=a_re, a_im=a_im,
                rows=deque(gram.arows(a_re, a_im, rob)),
                cmd=structs.inv_cmd_t.pack(rob=rob, layers=layers),
                b_re=np.asarray(b_re), b_im=np.asarray(b_im), rexp=[int(e) for e in rexp],
                mask=int(mask))


class Tb:
    def __init__(self, dut, seed):
        self.dut = dut
        # rows per group and output types of the unit, which may be smaller than the model's
        self.layers = NUM_LAYER
        self.ainv_row_t = structs.ainv_row_t
        self.inv_rsp_t = structs.inv_rsp_t
        self.prng = random.Random(seed)
        self.cycle = 0
        self.a_gap_p = 0.0
        self.pace = 0
        self.last_offer = -(1 << 30)
        self.ainv_ready_p = 1.0
        self.rsp_ready_p = 1.0
        self.jobs = []
        self.check_ldl = True
        self.offered = {}
        self.row_jobs = deque()
        self.cmd_jobs = deque()
        self.out_rows = []
        self.out_ldl = []
        self.ldl_checked = 0
        self.out_done = 0
        self.rsp_done = 0
        self.start_cycle = {}
        self.latency = []
        self.starts = []
        self.in_flight_max = 0
        self.errors_db = []

    async def reset(self, cycles=3):
        dut = self.dut
        dut.rst_n.value = 0
        dut.cmd_valid.value = 0
        dut.cmd.value = 0
        dut.a_valid.value = 0
        dut.a.value = 0
        dut.rsp_ready.value = 0
        dut.ainv_ready.value = 0
        for _ in range(cycles):
            await FallingEdge(dut.clk)
            self.cycle += 1
            await ReadOnly()
            assert not val(dut.ainv_valid) and not val(dut.rsp_valid), "output during reset"
            assert not val(dut.a_ready) and not val(dut.cmd_ready), "input ready during reset"
        await FallingEdge(dut.clk)
        dut.rst_n.value = 1

    def load(self, jobs):
        self.jobs = list(jobs)
        self.row_jobs = deque(jobs)
        self.offered = {}
        self.cmd_jobs = deque(jobs)
        self.out_rows = []
        self.out_ldl = []
        self.out_done = 0
        self.rsp_done = 0
        self.latency = []
        self.starts = []

    async def clock_loop(self):
        dut = self.dut
        while True:
            await FallingEdge(dut.clk)
            self.cycle += 1

            job = self.row_jobs[0] if self.row_jobs else None
            if job is not None and len(job["rows"]) == self.layers:
                a_on = self.cycle >= self.last_offer + self.pace
                if a_on and job["serial"] not in self.offered:
                    self.offered[job["serial"]] = self.cycle
                    self.last_offer = self.cycle
            else:
                a_on = job is not None and self.prng.random() >= self.a_gap_p
            dut.a_valid.value = int(a_on)
            dut.a.value = job["rows"][0] if a_on else 0
            cmd_on = bool(self.cmd_jobs)
            dut.cmd_valid.value = int(cmd_on)
            dut.cmd.value = self.cmd_jobs[0]["cmd"] if cmd_on else 0
            dut.ainv_ready.value = int(self.prng.random() < self.ainv_ready_p)
            dut.rsp_ready.value = int(self.prng.random() < self.rsp_ready_p)

            await ReadOnly()
            if a_on and val(dut.a_ready):
                if len(job["rows"]) == self.layers:
                    self.start_cycle[job["serial"]] = self.cycle
                    self.starts.append(self.cycle)
                job["rows"].popleft()
                if not job["rows"]:
                    self.row_jobs.popleft()
            if cmd_on and val(dut.cmd_ready):
                self.cmd_jobs.popleft()
            if val(dut.rsp_valid) and val(dut.rsp_ready):
                self.check_rsp(self.inv_rsp_t.unpack(val(dut.rsp)))
            if val(dut.ainv_valid) and val(dut.ainv_ready):
                self.out_rows.append(val(dut.ainv))
                if self.check_ldl:
                    self.out_ldl.append(val(dut.ainv_ldl))
                if len(self.out_rows) == self.layers:
                    self.check_rows()
            started = len(self.start_cycle)
            self.in_flight_max = max(self.in_flight_max, started - self.out_done)

    def check_rsp(self, fields):
        job = self.jobs[self.rsp_done]
        assert fields["rob"] == job["rob"], f"job {job['serial']}: response rob {fields['rob']}"
        assert fields["pivot_mask"] == job["mask"], (
            f"job {job['serial']} ({job['kind']}, {job['layers']} layers): pivot mask "
            f"{fields['pivot_mask']:#06x}, model {job['mask']:#06x}")
        assert fields["pivot_flag"] == int(job["mask"] != 0)
        self.rsp_done += 1

    def check_rows(self):
        job = self.jobs[self.out_done]
        b_re = np.zeros((self.layers, self.layers), dtype=np.int64)
        b_im = np.zeros((self.layers, self.layers), dtype=np.int64)
        rexp = [0] * self.layers
        for index, word in enumerate(self.out_rows):
            fields = self.ainv_row_t.unpack(word)
            assert fields["rob"] == job["rob"], f"job {job['serial']}: row rob {fields['rob']}"
            assert fields["row"] == index, f"job {job['serial']}: row {fields['row']} at {index}"
            assert fields["last"] == int(index == self.layers - 1)
            b_re[index], b_im[index] = formats.unpack_cplx(fields["data"], self.layers, inv.AINV_W)
            rexp[index] = formats.to_signed(fields["rexp"], structs.EXP_W)
        assert rexp == job["rexp"], (
            f"job {job['serial']} ({job['kind']}): rexp {rexp}, model {job['rexp']}")
        if not (np.array_equal(b_re, job["b_re"]) and np.array_equal(b_im, job["b_im"])):
            bad = np.argwhere((b_re != job["b_re"]) | (b_im != job["b_im"]))
            i, k = bad[0]
            raise AssertionError(
                f"job {job['serial']} ({job['kind']}, {job['layers']} layers): {len(bad)} "
                f"elements differ, first ({i},{k}) dut {b_re[i, k]}{b_im[i, k]:+d}j model "
                f"{job['b_re'][i, k]}{job['b_im'][i, k]:+d}j")
        if job["kind"] in ("equal", "spread", "los"):
            inverse = inv.to_float(b_re, b_im, rexp)
            exact = np.linalg.inv((job["a_re"] + 1j * job["a_im"]) * 2.0 ** (1 - gram.GRAM_W))
            error = np.sum(np.abs(inverse - exact) ** 2) / np.sum(np.abs(exact) ** 2)
            self.errors_db.append(10 * np.log10(error))
        if self.check_ldl:
            self.check_factors(job)
        self.latency.append(self.cycle - self.start_cycle[job["serial"]])
        self.out_rows = []
        self.out_ldl = []
        self.out_done += 1

    def check_factors(self, job):
        """ainv_ldl is held over the group's rows, and L D L^H gives back the leading block."""
        assert len(set(self.out_ldl)) == 1, f"job {job['serial']}: factors change within the group"
        fields = ldl_t.unpack(self.out_ldl[0])
        size = KBEST_LAYERS
        pivots = np.zeros(size)
        for i, pivot in enumerate(fields["pivot"]):
            assert pivot["mant"] >> (LDL_MANT_W - 1) == 1, (
                f"job {job['serial']}: pivot {i} mantissa {pivot['mant']:#x} not normalized")
            pivots[i] = pivot["mant"] * 2.0 ** formats.to_signed(pivot["exp"], LDL_EXP_W)
        lower = np.eye(size, dtype=complex)
        for j in range(1, size):
            for i in range(j):
                coef = fields["coef"][j * (j - 1) // 2 + i]
                value = (formats.to_signed(coef["re"], LDL_MANT_W)
                         + 1j * formats.to_signed(coef["im"], LDL_MANT_W))
                lower[j, i] = -value * 2.0 ** formats.to_signed(coef["exp"], LDL_EXP_W)
        if job["kind"] not in ("equal", "spread", "los", "colocated"):
            return
        lead = slice(0, size)
        exact = (job["a_re"][lead, lead] + 1j * job["a_im"][lead, lead]) * 2.0 ** (1 - gram.GRAM_W)
        rebuilt = lower @ np.diag(pivots) @ lower.conj().T
        error = np.linalg.norm(rebuilt - exact) / np.linalg.norm(exact)
        assert error < LDL_ERROR_LIMIT, (
            f"job {job['serial']} ({job['kind']}): L D L^H of the factors is {error:.2e} off "
            f"the leading block")
        self.ldl_checked += 1


async def run_jobs(tb, jobs, timeout):
    tb.load(jobs)
    task = cocotb.start_soon(tb.clock_loop())
    start = tb.cycle
    while tb.out_done < len(jobs) or tb.rsp_done < len(jobs):
        await FallingEdge(tb.dut.clk)
        assert tb.cycle - start < timeout, (
            f"timeout: {tb.out_done} row sets and {tb.rsp_done} responses of {len(jobs)}")
    task.cancel()


def start_clock(dut):
    cocotb.start_soon(Clock(dut.clk, 2, unit="ns").start())


@cocotb.test()
async def test_inv_model(dut):
    """Corner channels, every layer count, thresholds, backpressure: bit exact with the model."""
    start_clock(dut)
    rng = np.random.default_rng(21)
    tb = Tb(dut, seed=21)
    dut.pivot_thr.value = 128
    await tb.reset()
    kinds = ["spread", "equal", "colocated", "same", "los", "spread", "colocated", "spread"]
    jobs = []
    for serial in range(24):
        layers = serial % NUM_LAYER + 1
        kind = kinds[serial % len(kinds)]
        jobs.append(make_job(rng, serial, kind, layers, 128))
    tb.a_gap_p = 0.2
    tb.ainv_ready_p = 0.6
    tb.rsp_ready_p = 0.5
    await run_jobs(tb, jobs, timeout=40000)
    flagged = [job["serial"] for job in jobs if job["mask"]]
    dut._log.info("jobs with a flagged pivot: %s", flagged)
    assert flagged, "no job exercised the pivot clamp"
    dut._log.info("error against float64, worst %.1f dB", max(tb.errors_db))
    assert max(tb.errors_db) < -60.0, f"inverse error {max(tb.errors_db):.1f} dB"
    assert tb.ldl_checked >= 12, f"factors of only {tb.ldl_checked} groups checked"


@cocotb.test()
async def test_inv_threshold(dut):
    """A high threshold clamps many pivots, a zero threshold acts as 1."""
    start_clock(dut)
    rng = np.random.default_rng(22)
    tb = Tb(dut, seed=22)
    for pivot_thr in (1 << 22, 0):
        dut.pivot_thr.value = pivot_thr
        await tb.reset()
        jobs = [make_job(rng, s, kind, min(layers, NUM_LAYER), pivot_thr)
                for s, (kind, layers) in enumerate([("colocated", 16), ("same", 4),
                                                    ("spread", 16), ("los", 16),
                                                    ("same", 16)])]
        tb.ainv_ready_p = 0.8
        tb.rsp_ready_p = 0.3
        await run_jobs(tb, jobs, timeout=20000)
        dut._log.info("threshold %d: masks %s", pivot_thr, [hex(job["mask"]) for job in jobs])


@cocotb.test()
async def test_inv_hermitian(dut):
    """Hermitian inputs that are not positive definite, down to exponent saturation."""
    start_clock(dut)
    rng = np.random.default_rng(25)
    tb = Tb(dut, seed=25)
    dut.pivot_thr.value = 128
    await tb.reset()
    jobs = [make_job(rng, s, "hermitian", NUM_LAYER, 128) for s in range(6)]
    tb.ainv_ready_p = 0.7
    await run_jobs(tb, jobs, timeout=20000)


@cocotb.test()
async def test_inv_stall(dut):
    """Rare ainv_ready and rsp_ready: contexts wait at their output part, nothing is lost."""
    start_clock(dut)
    rng = np.random.default_rng(26)
    tb = Tb(dut, seed=26)
    dut.pivot_thr.value = 1 << 12
    await tb.reset()
    jobs = [make_job(rng, s, ["colocated", "spread", "same"][s % 3],
                     NUM_LAYER - s % NUM_LAYER, 1 << 12)
            for s in range(10)]
    tb.ainv_ready_p = 0.03
    tb.rsp_ready_p = 0.01
    await run_jobs(tb, jobs, timeout=60000)
    assert tb.in_flight_max >= 4, f"at most {tb.in_flight_max} groups in flight"
    dut._log.info("latencies under backpressure %s", tb.latency)


@cocotb.test()
async def test_inv_rate(dut):
    """Occupancy and latency against the targets, with groups back to back and paced."""
    start_clock(dut)
    rng = np.random.default_rng(23)
    tb = Tb(dut, seed=23)
    dut.pivot_thr.value = 128
    await tb.reset()

    # every row offered at once: four groups in flight, sustained rate
    jobs = [make_job(rng, s, ["spread", "equal"][s % 2], min([16, 1, 8, 3][s % 4], NUM_LAYER), 128)
            for s in range(16)]
    await run_jobs(tb, jobs, timeout=20000)
    dut._log.info("back to back: start intervals %s", [b - a for a, b in zip(tb.starts, tb.starts[1:])])
    dut._log.info("back to back: latencies %s", tb.latency)
    assert tb.in_flight_max >= 4, f"at most {tb.in_flight_max} groups in flight"
    occupancy = (tb.starts[12] - tb.starts[4]) / 8
    dut._log.info("occupancy %.1f cycles per group", occupancy)
    assert occupancy <= OCCUPANCY_TARGET, f"occupancy {occupancy:.1f} cycles per group"
    assert max(tb.latency) <= LATENCY_TARGET, f"latency {max(tb.latency)} cycles"

    # one group offered every 160 cycles: never refused, constant latency
    tb.pace = OCCUPANCY_TARGET
    jobs = [make_job(rng, s, ["equal", "colocated", "spread"][s % 3], s % NUM_LAYER + 1, 128)
            for s in range(12)]
    await run_jobs(tb, jobs, timeout=20000)
    waits = [tb.start_cycle[job["serial"]] - tb.offered[job["serial"]] for job in jobs]
    dut._log.info("paced: latencies %s, waits %s", tb.latency, waits)
    assert max(waits) == 0, f"a group offered at the sustained rate waited {max(waits)} cycles"
    assert max(tb.latency) <= LATENCY_TARGET, f"latency {max(tb.latency)} cycles"
    assert max(tb.latency) - min(tb.latency) <= 3, "latency depends on more than the phase"


@cocotb.test()
async def test_inv_reset(dut):
    """Reset in mid-traffic, then rows and a command in the first cycle after it ends."""
    start_clock(dut)
    rng = np.random.default_rng(24)
    tb = Tb(dut, seed=24)
    dut.pivot_thr.value = 128
    await tb.reset()
    jobs = [make_job(rng, s, "spread", NUM_LAYER, 128) for s in range(3)]
    tb.load(jobs)
    task = cocotb.start_soon(tb.clock_loop())
    # before the first group can finish, which takes about 560 cycles at 16 layers
    for _ in range(300 * NUM_LAYER // 16):
        await FallingEdge(dut.clk)
    task.cancel()
    assert tb.out_done == 0, "a group finished before the reset"
    await tb.reset(cycles=5)
    jobs = [make_job(rng, s, kind, NUM_LAYER, 128)
            for s, kind in enumerate(["spread", "colocated"])]
    await run_jobs(tb, jobs, timeout=4000)
