"""Unit tests of atl_reg_slice against a queue model."""

import os
import random
from collections import deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge, Timer

from atl_unit_config import unit_config

# Cycle watchdog, far above any test's need
WATCHDOG_CYCLES = 40_000


def slice_config():
    config = unit_config(("WIDTH", "SKID", "GATE_VALID"),
                         {"GATE_READY": 0, "EAGER_LOAD": 0, "GATE_CLOCK": 0})
    assert config["SKID"] or not config["GATE_READY"], "GATE_READY needs SKID"
    return config


def bit(signal, name):
    text = str(signal.value)
    assert text in ("0", "1"), f"{name} is {text}"
    return int(text)


def word(signal, name):
    text = str(signal.value)
    assert set(text) <= {"0", "1"}, f"{name} is {text}"
    return int(text, 2)


class SliceModel:
    """Beats held by the slice, oldest first, and the port_en of the last edge.
    With GATE_READY it also holds the in_ready flop, which starts low because
    the last edge before the model is made is in reset."""

    def __init__(self, skid, gate_valid, gate_ready=0):
        self.skid = skid
        self.gate_valid = gate_valid
        self.gate_ready = gate_ready
        self.capacity = 2 if skid else 1
        self.beats = deque()
        self.last_port_en = 1
        self.ready_q = 0

    def out_valid(self):
        return int(bool(self.beats) and (self.last_port_en or not self.gate_valid))

    def in_ready(self, out_valid, out_ready):
        if self.gate_ready:
            return self.ready_q
        if self.skid:
            # Skid entry empty
            return int(len(self.beats) < 2)
        return int(not self.beats or (out_valid and out_ready))

    def edge(self, rst_n, port_en, take, data, leave):
        """Returns the beat that left, or None."""
        left = self.beats.popleft() if leave else None
        if take:
            self.beats.append(data)
        if not rst_n:
            self.beats.clear()
        assert len(self.beats) <= self.capacity, \
            f"slice holds {len(self.beats)} beats, more than {self.capacity}"
        self.last_port_en = port_en
        self.ready_q = int(bool(port_en and rst_n and len(self.beats) < 2))
        return left


class Bench:
    def __init__(self, dut, seed_offset=0):
        self.dut = dut
        config = slice_config()
        self.width = config["WIDTH"]
        self.skid = config["SKID"]
        self.gate_valid = config["GATE_VALID"]
        self.gate_ready = config["GATE_READY"]
        self.model = SliceModel(self.skid, self.gate_valid, self.gate_ready)
        self.rng = random.Random(int(os.environ.get("ATL_SEED", "1")) * 1000 + seed_offset)
        self.cycle = 0
        self.received = []
        self.taken = []
        self.took = 0
        self.left = 0

    async def start(self):
        dut = self.dut
        Clock(dut.clk, 10, unit="ns").start()
        cocotb.start_soon(self.watchdog())
        dut.rst_n.value = 0
        dut.port_en.value = 1
        dut.in_valid.value = 0
        dut.in_data.value = 0
        dut.out_ready.value = 0
        for _ in range(3):
            await FallingEdge(dut.clk)
        self.model = SliceModel(self.skid, self.gate_valid, self.gate_ready)

        # A gated in_ready is low in the first cycle after reset
        if self.gate_ready:
            await self.step(0, 0)

    async def watchdog(self):
        for _ in range(WATCHDOG_CYCLES):
            await RisingEdge(self.dut.clk)
        assert False, f"watchdog: test still running after {WATCHDOG_CYCLES} cycles"

    def random_data(self):
        return self.rng.getrandbits(self.width)

    async def step(self, in_valid, out_ready, port_en=1, rst_n=1):
        """One cycle: checks the outputs of the last edge, drives the next inputs,
        then follows the handshakes of the coming edge in the model."""
        dut = self.dut
        model = self.model
        await FallingEdge(dut.clk)

        # Outputs of the last edge
        out_valid = bit(dut.out_valid, "out_valid")
        assert out_valid == model.out_valid(), \
            f"cycle {self.cycle}: out_valid {out_valid}, model holds {len(model.beats)} beats " \
            f"with port_en {model.last_port_en} at the last edge"
        out_data = word(dut.out_data, "out_data") if out_valid else None
        if out_valid:
            assert out_data == model.beats[0], \
                f"cycle {self.cycle}: out_data {out_data:#x}, expected {model.beats[0]:#x}"
        ready_before = bit(dut.in_ready, "in_ready")

        # Next inputs
        data = self.random_data()
        in_valid = int(in_valid and rst_n)
        dut.rst_n.value = rst_n
        dut.port_en.value = port_en
        dut.in_valid.value = in_valid
        dut.in_data.value = data
        dut.out_ready.value = out_ready
        await Timer(1, unit="ns")

        # The port outputs must not follow the inputs before the edge
        assert bit(dut.out_valid, "out_valid") == out_valid, \
            f"cycle {self.cycle}: out_valid changed between edges"
        if out_valid:
            assert word(dut.out_data, "out_data") == out_data, \
                f"cycle {self.cycle}: out_data changed between edges"
        in_ready = bit(dut.in_ready, "in_ready")
        expected_ready = model.in_ready(out_valid, out_ready)
        assert in_ready == expected_ready, \
            f"cycle {self.cycle}: in_ready {in_ready}, expected {expected_ready} " \
            f"(model holds {len(model.beats)} beats, out_valid {out_valid}, out_ready {out_ready})"
        if self.skid:
            assert in_ready == ready_before, f"cycle {self.cycle}: in_ready changed between edges"

        take = in_valid and in_ready
        leave = out_valid and out_ready
        left = model.edge(rst_n, port_en, take, data, leave)
        if take:
            self.taken.append(data)
            self.took += 1
        if leave:
            self.received.append(left)
            self.left += 1
        self.cycle += 1
        return take, leave

    async def drain(self, limit=20):
        for _ in range(limit):
            if not self.model.beats:
                break
            await self.step(0, 1)
        assert not self.model.beats, f"{len(self.model.beats)} beats not delivered"
        await self.step(0, 1)

    def check_all_delivered(self):
        assert self.received == self.taken, "beats out of order, lost or repeated"


async def random_phase(bench, cycles, valid_rate, ready_rate):
    for _ in range(cycles):
        await bench.step(int(bench.rng.random() < valid_rate), int(bench.rng.random() < ready_rate))


@cocotb.test()
async def test_random_traffic(dut):
    bench = Bench(dut, 1)
    await bench.start()
    for valid_rate, ready_rate in ((0.5, 0.5), (0.9, 0.3), (0.3, 0.9), (1.0, 0.7), (0.7, 1.0),
                                   (0.95, 0.95), (0.1, 0.1)):
        await random_phase(bench, 800, valid_rate, ready_rate)
    await bench.drain()
    bench.check_all_delivered()
    assert bench.took > 2500, f"only {bench.took} beats taken"
    dut._log.info("%d beats through the slice", bench.took)


@cocotb.test()
async def test_full_throughput(dut):
    bench = Bench(dut, 2)
    await bench.start()
    beats = 64

    # Ready held high, a beat offered every cycle
    for index in range(beats):
        take, _ = await bench.step(1, 1)
        assert take, f"beat {index} not taken in its own cycle"
    leaves = 0
    for _ in range(2):
        _, leave = await bench.step(0, 1)
        leaves += leave
    assert bench.left == beats, f"{bench.left} of {beats} beats out after {beats + 2} cycles"
    assert leaves == 1, "the last beat did not leave one cycle after it was taken"
    bench.check_all_delivered()

    # Again after the slice was filled behind a stalled consumer
    for _ in range(4):
        await bench.step(1, 0)
    start = bench.left
    for _ in range(beats):
        await bench.step(1, 1)
    assert bench.left - start == beats, \
        f"{bench.left - start} beats out in {beats} cycles from a full slice"
    await bench.drain()
    bench.check_all_delivered()


@cocotb.test()
async def test_port_enable_low_mid_traffic(dut):
    bench = Bench(dut, 3)
    await bench.start()
    rng = bench.rng
    for window in (1, 2, 3, 5, 12, 1, 40):
        await random_phase(bench, rng.randint(5, 30), 0.8, 0.7)
        for index in range(window):
            await bench.step(int(rng.random() < 0.8), int(rng.random() < 0.7), port_en=0)
            if bench.gate_valid and index > 0:
                assert bit(dut.out_valid, "out_valid") == 0, "out_valid high with port_en low"
        await bench.step(int(rng.random() < 0.8), int(rng.random() < 0.7), port_en=1)
        if bench.gate_valid:
            assert bit(dut.out_valid, "out_valid") == 0, "out_valid high with port_en low"

    # Ready high through the window, so only the gate holds the beats back
    await random_phase(bench, 10, 1.0, 0.0)
    await bench.step(0, 0, port_en=0)
    for _ in range(6):
        await bench.step(0, 1, port_en=0)
    if bench.gate_valid:
        assert len(bench.model.beats) == bench.model.capacity, "beats left while port_en was low"
    await bench.drain()
    bench.check_all_delivered()


@cocotb.test()
async def test_reset_mid_traffic(dut):
    bench = Bench(dut, 4)
    await bench.start()
    rng = bench.rng
    for length in (1, 2, 4, 1, 3):
        await random_phase(bench, rng.randint(10, 40), 0.8, 0.5)

        # Fill the slice, then reset it with beats offered
        await random_phase(bench, 4, 1.0, 0.0)
        assert bench.model.beats
        for _ in range(length):
            await bench.step(1, int(rng.random() < 0.5), port_en=rng.randint(0, 1), rst_n=0)
        lost = len(bench.taken) - len(bench.received)
        del bench.taken[len(bench.received):]

        # An access in the first cycle after reset. A gated in_ready took
        # rst_n low at the last edge, so the beat waits one cycle there.
        if bench.gate_ready:
            take, _ = await bench.step(1, 0)
            assert not take, "beat taken in the first cycle after reset with in_ready gated"
        take, _ = await bench.step(1, 0)
        assert take, "beat not taken in the first cycle after reset"
        assert bit(dut.out_valid, "out_valid") == 0
        _, leave = await bench.step(0, 1)
        assert leave, "the first beat after reset did not come out"
        dut._log.info("reset of %d cycles emptied %d beats", length, lost)
    await random_phase(bench, 200, 0.7, 0.7)
    await bench.drain()
    bench.check_all_delivered()


@cocotb.test()
async def test_port_enable_low_behind_full_slice(dut):
    bench = Bench(dut, 5)
    await bench.start()
    rng = bench.rng
    for window in (1, 2, 3, 6, 15, 1, 4):
        await random_phase(bench, rng.randint(8, 30), 0.8, 0.7)

        # Fill the slice behind a stalled consumer
        await random_phase(bench, 3, 1.0, 0.0)
        held = len(bench.model.beats)
        assert held == bench.model.capacity, f"slice holds {held} beats after the fill"

        # Beats offered and out_ready high while port_en is low
        left_before = bench.left
        took_before = bench.took
        readies = []
        for _ in range(window):
            await bench.step(1, 1, port_en=0)
            readies.append(bit(dut.in_ready, "in_ready"))
        delivered = bench.left - left_before
        taken = bench.took - took_before

        if bench.gate_valid:
            # Only the beat shown at the last edge with port_en high leaves
            assert delivered == 1, f"{delivered} beats left in a window of {window} cycles with port_en low"
        elif bench.gate_ready:
            # Completer form: the held beats drain, and nothing new comes in
            assert delivered == min(window, held), \
                f"{delivered} of {held} held beats delivered in {window} cycles with port_en low"
            assert not any(readies[1:]), f"in_ready high with port_en low: {readies}"
            assert taken == 0, f"{taken} beats taken into a full slice with port_en low"
        else:
            assert delivered == window, \
                f"{delivered} beats delivered in {window} cycles with port_en low, ungated slice"

        await random_phase(bench, rng.randint(2, 6), 0.8, 0.7)
    await bench.drain()
    bench.check_all_delivered()


@cocotb.test()
async def test_port_enable_random(dut):
    bench = Bench(dut, 6)
    await bench.start()
    rng = bench.rng
    port_en = 1
    low_cycles = 0
    for valid_rate, ready_rate in ((0.6, 0.6), (0.95, 0.4), (0.4, 0.95), (1.0, 1.0), (0.2, 0.3)):
        for _ in range(600):
            # Low windows of one cycle and longer
            port_en = int(rng.random() < (0.85 if port_en else 0.4))
            low_cycles += 1 - port_en
            await bench.step(int(rng.random() < valid_rate), int(rng.random() < ready_rate),
                             port_en=port_en)
    await bench.drain()
    bench.check_all_delivered()
    assert low_cycles > 300, f"port_en low in only {low_cycles} cycles"
    assert bench.took > 1000, f"only {bench.took} beats taken"
    dut._log.info("%d beats through the slice, port_en low in %d cycles", bench.took, low_cycles)
