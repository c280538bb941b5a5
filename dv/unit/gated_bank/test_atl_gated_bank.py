"""Unit tests of atl_gated_bank against a model array."""

import os
import random

import cocotb
from cocotb.clock import Clock
from cocotb.handle import HierarchyArrayObject, HierarchyObject
from cocotb.triggers import FallingEdge, RisingEdge, Timer

from atl_unit_config import unit_config

# Cycle watchdog, far above any test's need
WATCHDOG_CYCLES = 40_000


def has_signal(scope, name):
    try:
        getattr(scope, name)
    except AttributeError:
        return False
    return True


def find_clock_gates(scope, found):
    """Instances below scope that carry the ports of atl_clock_gate.

    The default simulator may log an undecodable GPI message while some scopes
    are iterated. The lookups are not affected, and a gate missed there fails
    the count check."""
    for child in scope:
        if isinstance(child, HierarchyObject):
            if all(has_signal(child, name) for name in ("clk", "en", "test_en", "clk_gated")):
                found.append(child)
                continue
            find_clock_gates(child, found)
        elif isinstance(child, HierarchyArrayObject):
            find_clock_gates(child, found)
    return found


def bank_config():
    return unit_config(("WIDTH", "DEPTH", "GROUP_SIZE", "RESET", "RESET_VALUE"))


class Bench:
    def __init__(self, dut, seed_offset=0):
        self.dut = dut
        config = bank_config()
        self.width = config["WIDTH"]
        self.depth = config["DEPTH"]
        self.group_size = config["GROUP_SIZE"]
        self.reset = config["RESET"]
        self.reset_value = config["RESET_VALUE"]
        self.addr_space = 1 << max(1, (self.depth - 1).bit_length())
        self.rng = random.Random(int(os.environ.get("ATL_SEED", "1")) * 1000 + seed_offset)

        # Entry values, None while unknown
        self.entries = [None] * self.depth
        # Text of each unknown entry when first seen, which must not change
        self.unknown_seen = [None] * self.depth
        self.cycle = 0
        self.writes = 0
        self.compared = 0

        # Clock gates and the group each one was seen to serve
        self.gates = []
        self.gate_group = {}
        self.gate_checks = 0

    async def start(self):
        dut = self.dut
        Clock(dut.clk, 10, unit="ns").start()
        cocotb.start_soon(self.watchdog())
        dut.rst_n.value = 0
        dut.we.value = 0
        dut.waddr.value = 0
        dut.wdata.value = 0
        await RisingEdge(dut.clk)
        await Timer(1, unit="ns")
        for _ in range(2):
            await self.step(rst_n=0)

    async def watchdog(self):
        for _ in range(WATCHDOG_CYCLES):
            await RisingEdge(self.dut.clk)
        assert False, f"watchdog: test still running after {WATCHDOG_CYCLES} cycles"

    def read_entries(self):
        text = str(self.dut.q.value).upper()
        total = self.depth * self.width
        assert len(text) == total, f"q has {len(text)} bits, expected {total}"
        return [text[total - (index + 1) * self.width:total - index * self.width]
                for index in range(self.depth)]

    def check(self, seen):
        for index, text in enumerate(seen):
            expected = self.entries[index]
            if expected is None:
                if self.unknown_seen[index] is None:
                    self.unknown_seen[index] = text
                assert text == self.unknown_seen[index], \
                    f"cycle {self.cycle}: unwritten entry {index} changed from " \
                    f"{self.unknown_seen[index]} to {text}"
                continue
            assert set(text) <= {"0", "1"}, f"cycle {self.cycle}: entry {index} is {text}"
            assert int(text, 2) == expected, \
                f"cycle {self.cycle}: entry {index} is {int(text, 2):#x}, expected {expected:#x}"
            self.compared += 1

    def expected_gates(self, we, waddr, rst_n):
        """Enables that the coming edge needs: every gate in reset with RESET=1,
        else the group of a written entry, else none. Returns a group or 'all'."""
        if self.reset and not rst_n:
            return "all"
        if we and waddr < self.depth:
            return waddr // self.group_size
        return None

    def check_gates(self, name, expected):
        levels = []
        for gate in self.gates:
            text = str(getattr(gate, name).value)
            assert text in ("0", "1"), f"cycle {self.cycle}: {gate._path}.{name} is {text}"
            levels.append(int(text))
        where = f"cycle {self.cycle}: {name} of the gates is {levels}"
        if expected == "all":
            assert all(levels), f"{where}, expected all high in reset"
        elif expected is None:
            assert not any(levels), f"{where}, expected all low without a write"
        else:
            assert sum(levels) == 1, f"{where}, expected one high for a write to group {expected}"
            gate = levels.index(1)
            group = self.gate_group.setdefault(gate, expected)
            assert group == expected, \
                f"{where}, gate {gate} opened for group {expected} after it opened for group {group}"
            assert list(self.gate_group.values()).count(expected) == 1, \
                f"{where}, two gates opened for group {expected}"
        self.gate_checks += 1

    async def step(self, we=0, waddr=0, wdata=0, rst_n=1):
        """One cycle: inputs are driven just after the rising edge, while the clock is
        high, and every entry is checked against the model after the edge."""
        dut = self.dut
        seen = self.read_entries()
        self.check(seen)

        dut.rst_n.value = rst_n
        dut.we.value = we
        dut.waddr.value = waddr
        dut.wdata.value = wdata
        await FallingEdge(dut.clk)
        assert self.read_entries() == seen, f"cycle {self.cycle}: q changed between edges"
        expected = self.expected_gates(we, waddr, rst_n)
        if self.gates:
            self.check_gates("en", expected)
        await RisingEdge(dut.clk)
        await Timer(1, unit="ns")

        # Gated clocks are high here only where the edge just passed reached a group
        if self.gates:
            self.check_gates("clk_gated", expected)

        # Model update for the edge just passed
        if self.reset and not rst_n:
            self.entries = [self.reset_value] * self.depth
        elif we and waddr < self.depth:
            self.entries[waddr] = wdata
            self.writes += 1
        self.cycle += 1

    async def random_writes(self, cycles, write_rate, addresses=None):
        rng = self.rng
        for _ in range(cycles):
            if rng.random() < write_rate:
                waddr = rng.choice(addresses) if addresses else rng.randrange(self.depth)
                await self.step(1, waddr, rng.getrandbits(self.width))
            else:
                # Idle inputs still move, so a gate that follows them shows
                await self.step(0, rng.randrange(self.addr_space), rng.getrandbits(self.width))

    def groups(self):
        return [list(range(first, min(first + self.group_size, self.depth)))
                for first in range(0, self.depth, self.group_size)]

    def finish(self):
        self.check(self.read_entries())
        self.dut._log.info("%d writes, %d entry comparisons", self.writes, self.compared)


@cocotb.test()
async def test_random_writes(dut):
    bench = Bench(dut, 1)
    await bench.start()
    if bench.reset:
        assert bench.entries == [bench.reset_value] * bench.depth

    await bench.random_writes(600, 0.5)
    await bench.random_writes(600, 0.95)
    await bench.random_writes(300, 0.1)

    # Bursts into one group, then across neighbouring groups
    for group in bench.groups():
        await bench.random_writes(40, 0.9, group)
    groups = bench.groups()
    for first, second in zip(groups, groups[1:]):
        await bench.random_writes(40, 1.0, first[-1:] + second[:1])

    # One entry in consecutive cycles, then every entry in address order
    for waddr in (0, bench.depth - 1, bench.depth // 2):
        for _ in range(4):
            await bench.step(1, waddr, bench.rng.getrandbits(bench.width))
    for waddr in list(range(bench.depth)) + list(reversed(range(bench.depth))):
        await bench.step(1, waddr, bench.rng.getrandbits(bench.width))

    # Addresses past the last entry write nothing
    for _ in range(200):
        if bench.addr_space > bench.depth and bench.rng.random() < 0.5:
            waddr = bench.rng.randrange(bench.depth, bench.addr_space)
        else:
            waddr = bench.rng.randrange(bench.depth)
        await bench.step(1, waddr, bench.rng.getrandbits(bench.width))

    await bench.random_writes(600, 0.7)
    bench.finish()
    assert None not in bench.entries, "some entry was never written"


@cocotb.test()
async def test_reset_mid_traffic(dut):
    bench = Bench(dut, 2)
    await bench.start()
    rng = bench.rng
    for length in (1, 2, 3, 1, 5):
        await bench.random_writes(rng.randint(20, 60), 0.8)

        if bench.reset:
            # Entries are loaded with RESET_VALUE, writes held off in reset
            for _ in range(length):
                await bench.step(0, rng.randrange(bench.depth), rng.getrandbits(bench.width), rst_n=0)
            assert bench.entries == [bench.reset_value] * bench.depth
        else:
            # No reset on the entries, writes keep landing
            for _ in range(length):
                await bench.step(int(rng.random() < 0.7), rng.randrange(bench.depth),
                                 rng.getrandbits(bench.width), rst_n=0)

        # A write in the first cycle after reset
        waddr = rng.randrange(bench.depth)
        await bench.step(1, waddr, rng.getrandbits(bench.width))
        await bench.step()
    await bench.random_writes(200, 0.7)
    bench.finish()


@cocotb.test()
async def test_gate_enables(dut):
    bench = Bench(dut, 3)
    await bench.start()
    bench.gates = find_clock_gates(dut.u_bank, [])
    groups = len(bench.groups())
    assert len(bench.gates) == groups, \
        f"found {len(bench.gates)} clock gates in the bank, expected one per group ({groups})"

    await bench.random_writes(400, 0.5)
    for group in bench.groups():
        await bench.random_writes(20, 1.0, group)
    for _ in range(60):
        waddr = bench.rng.randrange(bench.addr_space)
        await bench.step(1, waddr, bench.rng.getrandbits(bench.width))
    for length in (1, 3):
        await bench.random_writes(20, 0.7)
        for _ in range(length):
            await bench.step(0, 0, 0, rst_n=0)
    await bench.random_writes(200, 0.3)
    bench.finish()
    assert len(bench.gate_group) == groups, \
        f"only {len(bench.gate_group)} of {groups} gates were seen to open for a write"
    dut._log.info("gate enables and gated clocks checked in %d samples", bench.gate_checks)
