"""Port protocol monitor across resets: AXI valid rules, idle ports in reset and the edge at which readies rise."""

from dataclasses import dataclass, field

import cocotb
from cocotb.triggers import FallingEdge, ReadOnly

AXI_FIELDS = {
    "ar": ("id", "addr", "len", "size", "burst", "lock", "cache", "prot"),
    "aw": ("id", "addr", "len", "size", "burst", "lock", "cache", "prot"),
    "w": ("data", "strb", "last"),
    "r": ("id", "data", "resp", "last"),
    "b": ("id", "resp"),
}

READIES = ("s_axi_arready", "s_axi_awready", "s_axi_wready", "tl_ready")


@dataclass
class Channel:
    name: str
    valid: str
    ready: str
    payload: tuple
    block_valid: bool
    previous: tuple = None
    taken: list = field(default_factory=list)


@dataclass
class ResetSpan:
    n: int
    m: int = None
    ready_edge: int = None
    apb_waiting: bool = False
    aw_waiting: bool = False

    def quiet(self, cycle):
        return self.n <= cycle and (self.m is None or cycle <= self.m + 1)


def level(signal):
    """Integer value of a port, or None while it is X or Z."""
    value = signal.value
    return int(value) if value.is_resolvable else None


class PortMonitor:
    """Checks every AXI channel, APB and the link port at the falling edge, after the inputs have settled.

    Cycle k is the one that follows rising edge k of the environment's own
    counter, so a handshake seen in cycle k completes at edge k + 1. Edge n is
    the first that samples rst_n low and edge m the first that samples it high.
    """

    def __init__(self, env):
        self.env = env
        self.dut = env.dut
        self.bridge = env.bridge
        self.channels = []
        for prefix, block_side in (("s_axi", ("r", "b")), ("m_axi", ("ar", "aw", "w"))):
            if prefix == "m_axi" and not self.bridge:
                continue
            for name in ("ar", "aw", "w", "r", "b"):
                payload = tuple(f"{prefix}_{name}{item}" for item in AXI_FIELDS[name])
                if prefix == "s_axi" and name in ("r", "b"):
                    payload += (f"{prefix}_{name}user",)
                self.channels.append(Channel(f"{prefix} {name.upper()}", f"{prefix}_{name}valid",
                                             f"{prefix}_{name}ready", payload, name in block_side))
        self.quiet_outputs = ["s_axi_arready", "s_axi_awready", "s_axi_wready", "s_axi_rvalid", "s_axi_bvalid",
                              "apb_pready", "irq", "tl_tx_d_valid", "tl_tx_h_valid", "tl_rx_credit_vc0",
                              "tl_rx_credit_vc1", "tl_ready", "lp_req"]
        if self.bridge:
            self.quiet_outputs += ["m_axi_arvalid", "m_axi_awvalid", "m_axi_wvalid", "m_axi_rready", "m_axi_bready"]
        self.resets = []
        self.apb_done = []
        self.rx_taken = []
        self.errors = []
        self.reported = set()
        self.previous_rst = 1
        self.previous_apb = (0, 0)
        cocotb.start_soon(self.run())

    def fail(self, key, message):
        # One report per rule and reset keeps a long reset from flooding the log
        if key in self.reported:
            return
        self.reported.add(key)
        self.errors.append(message)
        self.env.fail(message)

    def span(self):
        return self.resets[-1] if self.resets else None

    async def run(self):
        while True:
            await FallingEdge(self.dut.clk)
            await ReadOnly()
            self.sample(self.env.cycle)

    def sample(self, cycle):
        dut = self.dut
        rst = level(dut.rst_n)

        # Reset edges
        if rst == 0 and self.previous_rst != 0:
            self.resets.append(ResetSpan(cycle + 1))
        elif rst == 1 and self.previous_rst == 0:
            self.span().m = cycle + 1
        self.previous_rst = rst
        span = self.span()
        index = len(self.resets)

        # Every handshake output idle from edge n to edge m + 2
        if span is not None and span.quiet(cycle):
            for name in self.quiet_outputs:
                value = level(getattr(dut, name))
                if value != 0:
                    self.fail((index, name), f"{name} is {value if value is not None else 'X'} in cycle {cycle}, "
                              f"inside reset {index} (edge n {span.n}, m {span.m}), where it must be low")
            if level(dut.apb_psel) and level(dut.apb_penable):
                span.apb_waiting = True
            elif span.m is not None and cycle == span.m + 1:
                span.apb_waiting = False
            if span.m is not None and cycle == span.m + 1:
                span.aw_waiting = level(dut.s_axi_awvalid) == 1

        # Readies exactly after edge m + 2
        if span is not None and span.m is not None and cycle == span.m + 2:
            span.ready_edge = cycle
            for name in READIES:
                # A W beat ahead of its AW may wait, so WREADY is checked with an AW waiting
                if name == "s_axi_wready" and not span.aw_waiting:
                    continue
                if level(getattr(dut, name)) != 1:
                    self.fail((index, name, "rise"), f"{name} low in cycle {cycle}, after edge m + 2 "
                              f"(n {span.n}, m {span.m}) of reset {index}")
            if span.apb_waiting and level(dut.apb_pready) != 1:
                self.fail((index, "apb_pready", "rise"), f"apb_pready low in cycle {cycle}, after edge m + 2 "
                          f"(n {span.n}, m {span.m}), with an APB access waiting through reset {index}")

        # AXI valid rules and handshakes
        for channel in self.channels:
            self.check_channel(channel, cycle, rst, span, index)

        # APB and RX lanes
        apb = (level(dut.apb_psel), level(dut.apb_penable))
        if apb == (1, 1) and level(dut.apb_pready) == 1:
            self.apb_done.append(cycle + 1)
            self.check_window(cycle, span, index, "APB transfer")
        for lane in ("lk_rx_d_valid", "lk_rx_h_valid"):
            if level(getattr(dut, lane)) == 1:
                self.rx_taken.append((cycle + 1, lane))

    def check_channel(self, channel, cycle, rst, span, index):
        dut = self.dut
        valid = level(getattr(dut, channel.valid))
        ready = level(getattr(dut, channel.ready))
        payload = tuple(str(getattr(dut, name).value) for name in channel.payload) if valid else None
        previous = channel.previous
        if previous is not None and previous[0] == 1 and previous[1] != 1:
            if channel.block_valid:
                exempt = span is not None and cycle == span.n
            else:
                # The testbench's own masters and local memory share rst_n with the block
                exempt = rst != 1 or previous[3] != 1
            if not exempt:
                if valid != 1:
                    self.fail((index, channel.name, "drop", cycle),
                              f"{channel.name} VALID fell in cycle {cycle} without a handshake")
                elif payload != previous[2]:
                    self.fail((index, channel.name, "payload", cycle),
                              f"{channel.name} payload changed in cycle {cycle} while VALID waited for READY")
        if valid == 1 and ready == 1:
            channel.taken.append(cycle + 1)
            self.check_window(cycle, span, index, f"{channel.name} transfer")
        channel.previous = (valid, ready, payload, rst)

    def check_window(self, cycle, span, index, what):
        if span is not None and span.quiet(cycle):
            self.fail((index, what, cycle), f"{what} completed at edge {cycle + 1}, inside reset {index} "
                      f"(edge n {span.n}, m {span.m}), before the readies rise")

    # Queries for the tests

    def channel(self, name):
        return next(channel for channel in self.channels if channel.name == name)

    def taken_between(self, name, first, last):
        return [edge for edge in self.channel(name).taken if first <= edge <= last]
