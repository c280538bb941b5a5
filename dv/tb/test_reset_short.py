"""Resets of one, two and three cycles at many alignments under busy traffic, on either top."""

import os

import cocotb
from cocotb.triggers import FallingEdge, RisingEdge

from atl_env import window_dest
from atl_port_monitor import level
from atl_remote_node import Behavior
from test_reset_ports import apb_write_at, check_span, drive_reset, setup, start_env

SEED = int(os.environ.get("ATL_SEED", "1"))

TRAFFIC_WINDOWS = (0, 1, 2, 3)
HEALTH_DEST = window_dest(6)
MAP_WINDOW = 5
IDLE_CYCLES = 16

# Cycles from the event of each kind to edge n, the first edge that samples
# rst_n low. The units take the reset two edges after edge n, so an APB write
# whose setup phase is sampled at edge start + 1 reaches the health manager or
# the map in the units' last cycle before reset for the small offsets.
OFFSETS = {
    "traffic": (2, 3, 4, 5, 6, 7),
    "command": (0, 1, 2, 3, 4, 5),
    "map": (0, 1, 2, 3, 4, 5, 6, 7),
    "drain": (0, 1, 2, 3, 4, 5, 6, 8, 12, 20, 32, 48),
    "power": (2, 3, 4, 5, 6, 7, 8, 10),
    "completer": (2, 5, 8, 14, 22, 32),
}


class Pump:
    """Background AXI reads and writes and, in the bridge, inbound requests, until a given cycle."""

    def __init__(self, env):
        self.env = env
        self.until = 0
        self.far_share = 0.4
        cocotb.start_soon(self.run())

    async def run(self):
        env = self.env
        while True:
            await RisingEdge(env.dut.clk)
            if env.cycle >= self.until or env.in_reset:
                continue
            if env.rng.random() < 0.6 and env.axi.ar.count() < 6 and env.axi.aw.count() < 6:
                env.random_request(list(range(8)), list(TRAFFIC_WINDOWS))
            if env.bridge and env.rng.random() < self.far_share and len(env.far.open) < 48:
                env.far.random_request()


class ShortResets:
    def __init__(self, env, monitor, length):
        self.env = env
        self.monitor = monitor
        self.length = length
        self.pump = Pump(env)
        self.session = env.session
        self.resets = 0
        self.last_n = None

    async def restart(self):
        """Software's setup after a reset, with a short idle count so that low power comes often."""
        env = self.env
        self.session = self.session % 15 + 1
        await setup(env, session=self.session)
        await env.write_reg("IDLE_CYCLES", IDLE_CYCLES)
        env.remote.behavior[HEALTH_DEST] = Behavior(latency=(10, 20))

    async def busy(self, cycles):
        self.pump.until = self.env.cycle + cycles
        await self.env.cycles(cycles)
        await FallingEdge(self.env.dut.clk)

    async def reset_at(self, n):
        """Traffic runs until just before edge n, then rst_n is low for the test's length."""
        env = self.env
        self.pump.until = n - 2
        await drive_reset(env, n, self.length)
        self.resets += 1
        self.last_n = n

    async def after(self, tasks=()):
        """Held APB accesses finish, software sets up again, and new traffic completes as the model says."""
        env = self.env
        for task in tasks:
            await task
        await self.restart()
        check_span(self.monitor, self.last_n, self.length)
        await self.busy(60)
        await env.wait_quiet()
        if env.bridge:
            await env.wait_far_quiet()
        env.check_errors()

    # One reset for each kind of event

    async def traffic(self, offset):
        await self.busy(80)
        await self.reset_at(self.env.cycle + offset)
        await self.after()

    async def command(self, offset):
        """A health command written over APB, alternately a failure and a drain of an idle destination."""
        env = self.env
        await self.busy(40)
        kind = env.regs["HCMD_START_DRAIN"] if offset % 2 else env.regs["HCMD_FORCE_FAIL"]
        start = env.cycle + 3
        log = {}
        task = cocotb.start_soon(apb_write_at(env, start, env.regs["DEST_CMD"], (kind << 16) | HEALTH_DEST, log))
        await self.reset_at(start + offset)
        await self.after([task])

    async def map(self, offset):
        """A map write, which waits for a free ingress cycle, against the reset."""
        env = self.env
        await env.write_reg("TBL_INDEX", MAP_WINDOW)
        await self.busy(40)
        start = env.cycle + 3
        value = (1 << 10) | window_dest(MAP_WINDOW)
        task = cocotb.start_soon(apb_write_at(env, start, env.regs["TBL_DATA"], value, drop_at=start + offset))
        await self.reset_at(start + offset)
        await self.after([task])

    async def drain(self, offset):
        """A drain of a failed destination, so that its marker and answer are in flight at the reset."""
        env = self.env
        await env.dest_command(HEALTH_DEST, env.regs["HCMD_FORCE_FAIL"])
        for _ in range(100):
            await env.write_reg("DEST_SEL", HEALTH_DEST)
            if not (await env.read_reg("DEST_STATUS") >> 8) & 1:
                break
        await self.busy(20)
        start = env.cycle + 3
        log = {}
        value = (env.regs["HCMD_START_DRAIN"] << 16) | HEALTH_DEST
        task = cocotb.start_soon(apb_write_at(env, start, env.regs["DEST_CMD"], value, log))
        self.pump.until = start + offset
        await self.reset_at(start + offset)
        await self.after([task])

    async def power(self, offset):
        """Reset around the entry to low power: before the acknowledge, with it, and with a wake in flight."""
        env = self.env
        await env.wait_quiet()
        if env.bridge:
            await env.wait_far_quiet()
        rose = None
        for _ in range(4 * IDLE_CYCLES + 200):
            await FallingEdge(env.dut.clk)
            if level(env.dut.lp_req) == 1:
                rose = env.cycle
                break
        assert rose is not None, "lp_req never rose while the port was idle"
        if offset % 2:
            env.axi.read(1, env.address(0), 0)
        await self.reset_at(rose + offset)
        await self.after()

    async def completer(self, offset):
        """A burst of inbound requests, so that local memory and the completer are busy at the reset."""
        env = self.env
        self.pump.far_share = 0.9
        await self.busy(40)
        self.pump.far_share = 0.4
        await self.reset_at(env.cycle + offset)
        await self.after()

    async def run(self):
        env = self.env
        for window in TRAFFIC_WINDOWS:
            env.remote.behavior[window_dest(window)] = Behavior(latency=(20, 60))
        await self.restart()
        kinds = ["traffic", "command", "map", "drain", "power"] + (["completer"] if env.bridge else [])
        for kind in kinds:
            for offset in OFFSETS[kind]:
                await getattr(self, kind)(offset)
        await self.busy(100)
        await env.finish_bridge()
        assert not self.monitor.errors, f"{len(self.monitor.errors)} port errors, first: {self.monitor.errors[0]}"
        env.log.info("%d resets of %d cycles", self.resets, self.length)


async def short_resets(dut, length, seed):
    env, monitor = await start_env(dut, seed, read_latency=(10, 40), write_latency=(10, 40))
    await ShortResets(env, monitor, length).run()


@cocotb.test()
async def test_reset_one_cycle(dut):
    """One-cycle resets against traffic, health commands, map writes, drains, low power and the completer."""
    await short_resets(dut, 1, SEED + 500)


@cocotb.test()
async def test_reset_two_cycles(dut):
    """Two-cycle resets at the same alignments."""
    await short_resets(dut, 2, SEED + 501)


@cocotb.test()
async def test_reset_three_cycles(dut):
    """Three-cycle resets at the same alignments."""
    await short_resets(dut, 3, SEED + 502)
