"""Top-level environment: clock, reset, AXI and APB agents, link and remote models, scoreboard."""

import logging
import random
import re
from collections import deque
from pathlib import Path

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge
from cocotbext.apb import Apb4Bus, ApbHost
from cocotbext.axi import AxiBus
from cocotbext.axi.axi_channels import AxiARSource, AxiAWSource, AxiBSink, AxiRSink, AxiWSource

from atl_defs import BEAT_BYTES, NUM_TAGS, DestState, ErrCode, MsgType
from atl_link_model import LinkModel
from atl_model import Config, ModelError, RequesterModel
from atl_remote_node import FULL_STROBE, Behavior, RemoteNode

REPO = Path(__file__).resolve().parents[2]
CLOCK_NS = 3
SRC_NODE = 0x15
WINDOW_SHIFT = 30

# A stimulus loop waits for the AXI queues to drain, so a port that never
# takes a request again would hang the test. Fail it after this many cycles.
STALL_LIMIT = 100000


def load_register_map(path=REPO / "sw" / "atl_regs.h"):
    names = {}
    for line in path.read_text().splitlines():
        found = re.match(r"#define\s+ATL_(\w+)\s+(0x[0-9A-Fa-f]+|\d+)\s*$", line.strip())
        if found:
            names[found.group(1)] = int(found.group(2), 0)
    return names


def window_dest(window):
    return 0x100 + 7 * window


COUNTER_REGISTERS = {
    "rsp_claimed": "CNT_RSP_CLAIMED",
    "rsp_late": "CNT_RSP_LATE",
    "rsp_stale": "CNT_RSP_STALE",
    "rsp_duplicate": "CNT_RSP_DUPLICATE",
    "rsp_malformed": "CNT_RSP_MALFORMED",
    "local_unsupported": "CNT_LOCAL_UNSUPPORTED",
    "local_decode": "CNT_LOCAL_DECODE",
    "local_dest_failed": "CNT_LOCAL_DEST_FAILED",
    "local_tags_quarantined": "CNT_LOCAL_TAGS_QUARANTINED",
    "inbound_dropped": "CNT_INBOUND_DROPPED",
}


class AxiAgent:
    """cocotbext-axi channel drivers on s_axi, with our own handshake monitor."""

    def __init__(self, env):
        dut = env.dut
        bus = AxiBus.from_prefix(dut, "s_axi")
        clock, reset = dut.clk, dut.rst_n
        self.env = env
        self.aw = AxiAWSource(bus.write.aw, clock, reset, False)
        self.w = AxiWSource(bus.write.w, clock, reset, False)
        self.b = AxiBSink(bus.write.b, clock, reset, False)
        self.ar = AxiARSource(bus.read.ar, clock, reset, False)
        self.r = AxiRSink(bus.read.r, clock, reset, False)
        self.dut = dut
        self.reset_state()

    def reset_state(self):
        self.aw_accepted = deque()
        self.w_bursts = deque()
        self.w_current = []
        self.r_partial = {}
        self.accepted = 0
        self.completed = 0
        self.r_beats = 0
        self.last_accept_cycle = {}
        self.read_accept_cycles = []
        self.stall_start = None

    def clear_sources(self):
        for source in (self.aw, self.w, self.ar):
            source.clear()

    def idle(self):
        return self.aw.idle() and self.w.idle() and self.ar.idle()

    def set_ready(self, probability, rng):
        def pattern():
            while True:
                yield rng.random() >= probability

        if probability >= 1.0:
            self.r.set_pause_generator(None)
            self.b.set_pause_generator(None)
            self.r.pause = False
            self.b.pause = False
        else:
            self.r.set_pause_generator(pattern())
            self.b.set_pause_generator(pattern())

    # Stimulus

    def read(self, axi_id, addr, arlen=0, size=6, burst=1, lock=0, prot=0):
        beat = self.ar._transaction_obj()
        beat.arid, beat.araddr, beat.arlen, beat.arsize = axi_id, addr, arlen, size
        beat.arburst, beat.arlock, beat.arcache, beat.arprot = burst, lock, 0b0011, prot
        self.ar.send_nowait(beat)

    def write(self, axi_id, addr, awlen=0, data=None, strobes=None, size=6, burst=1, lock=0, prot=0):
        beat = self.aw._transaction_obj()
        beat.awid, beat.awaddr, beat.awlen, beat.awsize = axi_id, addr, awlen, size
        beat.awburst, beat.awlock, beat.awcache, beat.awprot = burst, lock, 0b0011, prot
        self.aw.send_nowait(beat)
        self.write_data(awlen + 1, data, strobes)

    def write_data(self, count, data=None, strobes=None):
        for index in range(count):
            beat = self.w._transaction_obj()
            beat.wdata = data[index] if data else self.env.rng.getrandbits(512)
            beat.wstrb = strobes[index] if strobes else FULL_STROBE
            beat.wlast = int(index == count - 1)
            self.w.send_nowait(beat)

    # Monitor, sampled at the falling edge

    def watch_stall(self, cycle):
        dut = self.dut
        waiting = False
        for channel in ("ar", "aw", "w"):
            if int(getattr(dut, f"s_axi_{channel}valid").value):
                if int(getattr(dut, f"s_axi_{channel}ready").value):
                    self.stall_start = None
                    return
                waiting = True
        if not waiting or self.stall_start is None:
            self.stall_start = cycle
        elif cycle - self.stall_start == STALL_LIMIT:
            self.env.fail(f"no AR, AW or W handshake for {STALL_LIMIT} cycles with VALID held "
                          f"({self.ar.count()} AR, {self.aw.count()} AW and {self.w.count()} W queued)")

    def sample(self, cycle):
        dut = self.dut
        model = self.env.model
        self.watch_stall(cycle)

        if int(dut.s_axi_arvalid.value) and int(dut.s_axi_arready.value):
            fields = (int(dut.s_axi_arid.value), int(dut.s_axi_araddr.value), int(dut.s_axi_arlen.value),
                      int(dut.s_axi_arsize.value), int(dut.s_axi_arburst.value), int(dut.s_axi_arlock.value),
                      int(dut.s_axi_arprot.value))
            axi_id, addr, arlen, size, burst, lock, prot = fields
            model.accept(False, axi_id, addr, arlen, size, burst, lock, prot, cycle)
            self.accepted += 1
            self.last_accept_cycle[(False, axi_id)] = cycle
            self.read_accept_cycles.append(cycle)

        if int(dut.s_axi_awvalid.value) and int(dut.s_axi_awready.value):
            self.aw_accepted.append((int(dut.s_axi_awid.value), int(dut.s_axi_awaddr.value),
                                     int(dut.s_axi_awlen.value), int(dut.s_axi_awsize.value),
                                     int(dut.s_axi_awburst.value), int(dut.s_axi_awlock.value),
                                     int(dut.s_axi_awprot.value), cycle))

        if int(dut.s_axi_wvalid.value) and int(dut.s_axi_wready.value):
            self.w_current.append((int(dut.s_axi_wdata.value), int(dut.s_axi_wstrb.value)))
            if int(dut.s_axi_wlast.value):
                self.w_bursts.append((self.w_current, cycle))
                self.w_current = []

        while self.aw_accepted and self.w_bursts:
            axi_id, addr, awlen, size, burst, lock, prot, aw_cycle = self.aw_accepted.popleft()
            beats, w_cycle = self.w_bursts.popleft()
            if len(beats) != awlen + 1:
                self.env.fail(f"testbench sent {len(beats)} W beats for AWLEN {awlen}")
            model.accept(True, axi_id, addr, awlen, size, burst, lock, prot, max(aw_cycle, w_cycle),
                         [data for data, _ in beats], [strobe for _, strobe in beats])
            self.accepted += 1
            self.last_accept_cycle[(True, axi_id)] = cycle

        if int(dut.s_axi_rvalid.value) and int(dut.s_axi_rready.value):
            axi_id = int(dut.s_axi_rid.value)
            beat = (int(dut.s_axi_rdata.value), int(dut.s_axi_rresp.value), int(dut.s_axi_ruser.value))
            self.r_beats += 1
            self.r_partial.setdefault(axi_id, []).append(beat)
            if int(dut.s_axi_rlast.value):
                beats = self.r_partial.pop(axi_id)
                codes = {(resp, user) for _, resp, user in beats}
                if len(codes) != 1:
                    self.env.fail(f"R on id {axi_id} changes RRESP or RUSER inside a burst: {codes}")
                resp, user = beats[-1][1], beats[-1][2]
                model.on_completion(False, axi_id, user, resp, [data for data, _, _ in beats], cycle)
                self.completed += 1
                self.r.clear()

        if int(dut.s_axi_bvalid.value) and int(dut.s_axi_bready.value):
            model.on_completion(True, int(dut.s_axi_bid.value), int(dut.s_axi_buser.value),
                                int(dut.s_axi_bresp.value), [], cycle)
            self.completed += 1
            self.b.clear()


class Env:
    def __init__(self, dut, seed=1, tx_depth=(64, 64)):
        self.dut = dut
        self.log = logging.getLogger("cocotb.tb")
        self.rng = random.Random(seed)
        self.regs = load_register_map()
        self.src_node = SRC_NODE
        self.model = RequesterModel(Config(aperture_base=0, window_shift=WINDOW_SHIFT, src_node=SRC_NODE))
        self.errors = []
        self.cycle = 0
        self.in_reset = True
        self.link = LinkModel(dut, self, tx_depth, self.rng)
        self.remote = RemoteNode(self, self.rng)
        self.link.tx_listeners.append(self.on_link_transmit)
        self.link.rx_listeners.append(self.on_link_receive)
        self.deliveries = []
        self.session = 0
        self.ready_low_cycles = 0

        dut.rst_n.value = 0
        dut.src_node.value = SRC_NODE
        dut.lp_ack.value = 0
        for name in ("lk_tx_credit_vc0", "lk_tx_credit_vc1", "lk_rx_d_valid", "lk_rx_d_sop", "lk_rx_d_eop",
                     "lk_rx_d_vc", "lk_rx_d_hdr", "lk_rx_d_data", "lk_rx_d_be", "lk_rx_h_valid", "lk_rx_h_hdr"):
            getattr(dut, name).value = 0
        self.axi = AxiAgent(self)
        self.apb = ApbHost(Apb4Bus.from_prefix(dut, "apb"), dut.clk)
        self.apb.return_int = True
        self.apb.log.setLevel(logging.WARNING)
        for name in ("aw", "w", "b", "ar", "r"):
            getattr(self.axi, name).log.setLevel(logging.WARNING)
        # The clock starts low, so the first rising edge already samples rst_n low
        cocotb.start_soon(Clock(dut.clk, CLOCK_NS, unit="ns").start(start_high=False))
        cocotb.start_soon(self.run())

    # Errors

    def fail(self, message):
        if len(self.errors) < 50:
            self.log.error("cycle %d: %s", self.cycle, message)
        self.errors.append(message)

    def check_errors(self):
        assert not self.errors, f"{len(self.errors)} errors, first: {self.errors[0]}"

    # Clocked loop

    async def run(self):
        while True:
            await RisingEdge(self.dut.clk)
            self.cycle += 1
            try:
                self.remote.tick(self.cycle, self.link)
                self.link.drive(self.cycle)
            except ModelError as error:
                self.fail(str(error))
            await FallingEdge(self.dut.clk)
            try:
                if self.in_reset:
                    self.check_quiet_in_reset()
                self.link.sample(self.cycle)
                if not self.in_reset:
                    self.axi.sample(self.cycle)
            except ModelError as error:
                self.fail(str(error))

    def check_quiet_in_reset(self):
        dut = self.dut
        for name in ("s_axi_arready", "s_axi_awready", "s_axi_wready", "apb_pready", "tl_ready"):
            if int(getattr(dut, name).value):
                self.fail(f"{name} high in reset")
        if int(dut.tl_rx_credit_vc0.value) or int(dut.tl_rx_credit_vc1.value):
            self.fail("RX credits returned in reset")

    def on_link_transmit(self, message, cycle):
        header = message.header
        if header.mtype == MsgType.DRAIN_MARKER:
            self.remote.on_request(message, cycle)
            return
        self.model.on_transmit(header, message.beats, self.cycle)
        self.remote.on_request(message, cycle)

    def on_link_receive(self, message, cycle):
        header = message.header
        if message.vc == 0:
            self.model.on_inbound_request()
            return
        if header.mtype == MsgType.DRAIN_ANSWER:
            self.model.drain_answered(header.src)
            return
        self.model.on_response(header, [data for data, _ in message.beats], cycle)

    # Reset and configuration

    async def cycles(self, count):
        for _ in range(count):
            await RisingEdge(self.dut.clk)

    async def enter_reset(self):
        # The reset is synchronous, so ports are checked from the first edge that samples it
        self.dut.rst_n.value = 0
        self.axi.clear_sources()
        await RisingEdge(self.dut.clk)
        self.in_reset = True

    async def reset(self, cycles=10):
        await self.enter_reset()
        # The node number is a strap, so a test changes it only in reset
        self.dut.src_node.value = self.src_node
        await self.cycles(cycles)
        self.model.reset(self.cycle)
        self.model.cfg = Config(aperture_base=0, window_shift=WINDOW_SHIFT, src_node=self.src_node)
        self.model.reset_counters()
        self.axi.reset_state()
        self.link.reset_state()
        await self.release_reset()

    async def release_reset(self):
        # Release on the falling edge. A release at the rising edge lets an
        # assertion disabled by rst_n see the new rst_n with values sampled in
        # reset, and the next rising edge is the first one out of reset either way.
        await FallingEdge(self.dut.clk)
        self.dut.rst_n.value = 1
        self.in_reset = False

    async def wait_ready(self, limit=2000):
        for _ in range(limit):
            if self.link.ready_seen:
                return
            await RisingEdge(self.dut.clk)
        self.fail("tl_ready did not rise")

    async def write_reg(self, name, value):
        await self.apb.write(self.regs[name], value & 0xFFFFFFFF)

    async def read_reg(self, name):
        return await self.apb.read(self.regs[name])

    async def set_session(self, session):
        await self.write_reg("SESSION", (1 << 31) | session)
        self.session = session
        self.model.write_session(session)

    async def set_map(self, window, valid, dest):
        await self.write_reg("TBL_INDEX", window)
        await self.write_reg("TBL_DATA", (int(valid) << 10) | dest)
        self.model.write_map(window, valid, dest)

    async def set_class(self, axi_id, tclass):
        await self.write_reg("TBL_INDEX", (1 << 16) | axi_id)
        await self.write_reg("TBL_DATA", tclass)
        self.model.set_class(axi_id, tclass)

    async def set_timeouts(self, timebase_div, epoch_ticks):
        await self.write_reg("TIMEBASE_DIV", timebase_div)
        for tclass, ticks in enumerate(epoch_ticks):
            await self.write_reg(f"EPOCH_TICKS{tclass}", ticks)
        self.model.cfg.timebase_div = timebase_div
        self.model.cfg.epoch_ticks = list(epoch_ticks)

    async def set_thresholds(self, suspect, fail):
        await self.write_reg("HEALTH_THRESH", (fail << 8) | suspect)
        self.model.cfg.suspect_threshold = suspect
        self.model.cfg.fail_threshold = fail

    async def dest_command(self, dest, kind):
        await self.write_reg("DEST_CMD", (kind << 16) | dest)
        for _ in range(200):
            status = await self.read_reg("DEST_CMD")
            if not status >> 31:
                return not (status >> 30) & 1
        self.fail(f"destination command {kind} on {dest} stays busy")
        return False

    async def dest_status(self, dest):
        await self.write_reg("DEST_SEL", dest)
        status = await self.read_reg("DEST_STATUS")
        return DestState(status & 3), (status >> 4) & 0xF, bool((status >> 8) & 1)

    async def bring_up(self, windows=16, session=None, classes=None, invalid_windows=(100, 101), after_reset=None):
        await self.reset()
        await self.wait_ready()
        if after_reset is not None:
            await after_reset(self)
        await self.program_map(windows, invalid_windows)
        if classes is not None:
            for axi_id in range(256):
                await self.set_class(axi_id, classes(axi_id))
        await self.set_session(self.rng.randrange(16) if session is None else session)

    async def program_map(self, windows=16, invalid_windows=(100, 101)):
        for window in range(windows):
            await self.set_map(window, True, window_dest(window))
        for window in invalid_windows:
            await self.set_map(window, False, 0)

    # Traffic

    def address(self, window, beats=1):
        line = self.rng.randrange(0, (1 << 16) // BEAT_BYTES)
        page_lines = 4096 // BEAT_BYTES
        line -= line % page_lines
        line += self.rng.randrange(0, page_lines - beats + 1)
        return (window << WINDOW_SHIFT) + line * BEAT_BYTES

    def random_request(self, ids, windows, write_share=0.4, max_beats=4):
        axi_id = self.rng.choice(ids)
        window = self.rng.choice(windows)
        beats = self.rng.randint(1, max_beats)
        addr = self.address(window, beats)
        if self.rng.random() < write_share:
            strobes = [FULL_STROBE if self.rng.random() < 0.7 else self.rng.getrandbits(64) for _ in range(beats)]
            self.axi.write(axi_id, addr, beats - 1, strobes=strobes)
        else:
            self.axi.read(axi_id, addr, beats - 1)

    async def wait_quiet(self, limit=20000):
        for _ in range(limit):
            if self.errors:
                return False
            if (not self.model.outstanding() and self.axi.idle() and not self.axi.aw_accepted
                    and not self.axi.w_bursts):
                return True
            await RisingEdge(self.dut.clk)
        left = self.model.outstanding()
        self.fail(f"{len(left)} requests still open after {limit} cycles, first: "
                  + (f"id {left[0].axi_id} addr {left[0].addr:#x} write {left[0].write} tag {left[0].tag}"
                     if left else "AXI sources not idle"))
        return False

    async def full_rate_reads(self, count, limit=20000):
        """64 B reads to windows 0 to 3 at a fixed 40-cycle round trip; returns the cycles they took."""
        for window in range(4):
            self.remote.behavior[window_dest(window)] = Behavior(latency=(40, 40))
        await self.wait_quiet()
        start_beats, start = self.axi.r_beats, self.cycle
        for index in range(count):
            self.axi.read(index % 32, ((index % 4) << 30) + 0x40 * (index % 512), 0)
        while self.axi.r_beats - start_beats < count and self.cycle - start < limit and not self.errors:
            await RisingEdge(self.dut.clk)
        return self.cycle - start

    async def finish(self, quarantined=0, check_counters=True):
        """End of test: everything completed, counters as the model says, every tag back."""
        await self.wait_quiet()
        for _ in range(20000):
            if self.remote.idle() and self.link.rx_idle():
                break
            await RisingEdge(self.dut.clk)
        await self.cycles(50)
        if self.model.unsent:
            self.fail(f"{len(self.model.unsent)} link requests were never sent")
        if check_counters:
            values = {}
            for name, register in COUNTER_REGISTERS.items():
                values[name] = await self.read_reg(register)
            for problem in self.model.check_counters(values):
                self.fail(problem)
            self.log.info("counters %s", values)
        tag_count = await self.read_reg("TAG_COUNT")
        free, held = tag_count & 0x3FF, (tag_count >> 16) & 0x3FF
        if free != NUM_TAGS - quarantined or held != quarantined:
            self.fail(f"TAG_COUNT shows {free} free and {held} quarantined, expected "
                      f"{NUM_TAGS - quarantined} and {quarantined}")
        model_quarantined = len(self.model.tags_in_use())
        if model_quarantined != quarantined:
            self.fail(f"model holds {model_quarantined} tags, test expected {quarantined}")
        self.check_errors()


def error_name(code):
    try:
        return ErrCode(code).name
    except ValueError:
        return str(code)
