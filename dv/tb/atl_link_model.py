"""Link-layer model below the block: both lanes per direction, credits per VC in beats."""

from collections import deque
from dataclasses import dataclass, field

from atl_defs import RX_DEPTH, Header, MsgType, message_beats, message_credits, message_vc, reserved_bits

MAX_CREDIT_PER_CYCLE = 2


@dataclass
class Message:
    header: Header
    beats: list = field(default_factory=list)
    vc: int = 0
    sop_cycle: int = 0
    order: int = 0
    complete: bool = False
    note: str = ""
    raw_header: int = None
    # Idle cycles on the RX data lane after each beat, none if not given
    gaps: list = None


class LinkModel:
    """Drives the RX lanes and TX credits and checks what the block sends.

    Inputs are driven just after the rising edge and outputs sampled at the
    falling edge, so a sampled handshake belongs to the next rising edge.
    """

    def __init__(self, dut, env, tx_depth=(64, 64), rng=None):
        self.dut = dut
        self.env = env
        self.rng = rng
        self.tx_depth = list(tx_depth)
        self.credit_latency = 4
        self.deliver_latency = 2
        self.starve = [False, False]
        self.rx_pause = 0.0
        self.reset_state()
        self.tx_listeners = []
        self.rx_listeners = []
        self.lp_ack_delay = 3
        self.lp_wake_delay = 0
        self.lp_ack = 0
        self.lp_counter = 0
        self.lp_wake_counter = 0

    def reset_state(self):
        self.tx_credits = [0, 0]
        self.tx_to_return = [0, 0]
        self.credit_pipe = deque()
        self.rx_credits = [0, 0]
        self.rx_queue = {0: deque(), 1: deque()}
        self.rx_header_queue = deque()
        self.rx_current = None
        self.rx_current_index = 0
        self.rx_gap = 0
        self.tx_open = None
        self.tx_order = 0
        self.vc0_pending = deque()
        self.ready_seen = False
        self.tx_beats = [0, 0]
        self.rx_beats = [0, 0]

    # RX side: messages from the remote node into the block

    def send(self, message):
        if message.header.mtype in (MsgType.RD_REQ, MsgType.DRAIN_MARKER) and message.vc == 0:
            self.rx_header_queue.append(message)
        else:
            self.rx_queue[message.vc].append(message)

    def rx_idle(self):
        return not (self.rx_queue[0] or self.rx_queue[1] or self.rx_header_queue or self.rx_current)

    def drive(self, cycle):
        dut = self.dut
        ready = self.ready_seen
        credit_return = [0, 0]

        # TX credits back to the block
        if ready:
            while self.credit_pipe and self.credit_pipe[0][0] <= cycle:
                _, vc, beats = self.credit_pipe.popleft()
                self.tx_to_return[vc] += beats
            for vc in (0, 1):
                if not self.starve[vc]:
                    credit_return[vc] = min(MAX_CREDIT_PER_CYCLE, self.tx_to_return[vc])
                    self.tx_to_return[vc] -= credit_return[vc]
                    self.tx_credits[vc] += credit_return[vc]
        dut.lk_tx_credit_vc0.value = credit_return[0]
        dut.lk_tx_credit_vc1.value = credit_return[1]

        # Data lane
        data_valid = 0
        if ready and not self.lp_ack:
            if self.rx_current is None and not self.paused():
                self.rx_current = self.pick_rx()
                self.rx_current_index = 0
            if self.rx_current is not None and self.rx_gap:
                self.rx_gap -= 1
            elif self.rx_current is not None:
                message = self.rx_current
                index = self.rx_current_index
                data, strobe = message.beats[index] if message.beats else (0, 0)
                dut.lk_rx_d_valid.value = 1
                dut.lk_rx_d_sop.value = int(index == 0)
                dut.lk_rx_d_eop.value = int(index == len(message.beats) - 1 or not message.beats)
                dut.lk_rx_d_vc.value = message.vc
                dut.lk_rx_d_hdr.value = message.header.pack() if index == 0 else 0
                dut.lk_rx_d_data.value = data
                dut.lk_rx_d_be.value = strobe
                data_valid = 1
                if index == 0:
                    message.sop_cycle = cycle
                    for listener in self.rx_listeners:
                        listener(message, cycle)
                self.rx_beats[message.vc] += 1
                self.rx_current_index += 1
                if self.rx_current_index >= max(1, len(message.beats)):
                    self.rx_current = None
                elif message.gaps and index < len(message.gaps):
                    self.rx_gap = message.gaps[index]
        if not data_valid:
            dut.lk_rx_d_valid.value = 0
            dut.lk_rx_d_sop.value = 0
            dut.lk_rx_d_eop.value = 0

        # Header lane
        header_valid = 0
        if ready and not self.lp_ack and self.rx_header_queue and self.rx_credits[0] >= 1:
            message = self.rx_header_queue.popleft()
            self.rx_credits[0] -= 1
            dut.lk_rx_h_valid.value = 1
            dut.lk_rx_h_hdr.value = message.header.pack()
            message.sop_cycle = cycle
            for listener in self.rx_listeners:
                listener(message, cycle)
            header_valid = 1
        if not header_valid:
            dut.lk_rx_h_valid.value = 0

        dut.lp_ack.value = self.lp_ack

    def paused(self):
        return self.rx_pause and self.rng.random() < self.rx_pause

    def pick_rx(self):
        for vc in (1, 0):
            queue = self.rx_queue[vc]
            if queue:
                message = queue[0]
                cost = max(1, len(message.beats))
                if self.rx_credits[vc] >= cost:
                    queue.popleft()
                    self.rx_credits[vc] -= cost
                    return message
        return None

    # Sampling at the falling edge

    def sample(self, cycle):
        dut = self.dut
        ready = int(dut.tl_ready.value)

        if not ready:
            # Credit state for this port is cleared while tl_ready is low
            if self.ready_seen:
                self.env.log.info("tl_ready fell at cycle %d", cycle)
            self.ready_seen = False
            self.tx_credits = [0, 0]
            self.tx_to_return = [0, 0]
            self.credit_pipe.clear()
            self.rx_credits = [0, 0]
            self.rx_current = None
            self.rx_gap = 0
            self.tx_open = None
            self.vc0_pending.clear()
            self.check_quiet_tx(cycle, "while tl_ready is low")
            return
        if not self.ready_seen:
            self.env.log.info("tl_ready rose at cycle %d", cycle)
            self.tx_to_return = list(self.tx_depth)
        self.ready_seen = True

        # RX credits from the block
        for vc, name in ((0, "tl_rx_credit_vc0"), (1, "tl_rx_credit_vc1")):
            returned = int(getattr(dut, name).value)
            if returned > MAX_CREDIT_PER_CYCLE:
                self.env.fail(f"{name} = {returned} at cycle {cycle}")
            self.rx_credits[vc] += returned
            if self.rx_credits[vc] > RX_DEPTH[vc]:
                self.env.fail(f"VC {vc} RX credits {self.rx_credits[vc]} exceed the receive depth "
                              f"{RX_DEPTH[vc]} at cycle {cycle}")

        # Low-power handshake
        driven_ack = self.lp_ack
        lp_req = int(dut.lp_req.value)
        if lp_req and not self.lp_ack:
            self.lp_counter += 1
            if self.lp_counter >= self.lp_ack_delay and self.rx_idle():
                self.lp_ack = 1
                self.lp_counter = 0
        elif self.lp_ack and (not lp_req or not self.rx_idle()):
            # Leaving the low-power state takes lp_wake_delay more cycles
            self.lp_wake_counter += 1
            if self.lp_wake_counter > self.lp_wake_delay:
                self.lp_ack = 0
                self.lp_wake_counter = 0
        else:
            self.lp_counter = 0
            self.lp_wake_counter = 0

        # TX lanes
        data_valid = int(dut.tl_tx_d_valid.value)
        header_valid = int(dut.tl_tx_h_valid.value)
        if (data_valid or header_valid) and (lp_req or driven_ack):
            self.env.fail(f"message sent during the low-power handshake at cycle {cycle}")
        if data_valid:
            self.sample_data_beat(cycle)
        if header_valid:
            word = int(dut.tl_tx_h_hdr.value)
            header = Header.unpack(word)
            if header.mtype not in (MsgType.RD_REQ, MsgType.DRAIN_MARKER):
                self.env.fail(f"header lane carries type {header.mtype} at cycle {cycle}")
            self.check_reserved(word, cycle)
            self.take_credits(0, 1, cycle)
            message = Message(header, [], 0, cycle, self.next_order(), complete=True, raw_header=word)
            self.vc0_pending.append(message)
            self.tx_beats[0] += 1
        self.deliver(cycle)

    def check_quiet_tx(self, cycle, when):
        data_valid = int(self.dut.tl_tx_d_valid.value)
        header_valid = int(self.dut.tl_tx_h_valid.value)
        if data_valid or header_valid:
            self.env.fail(f"message sent {when} at cycle {cycle} (data lane {data_valid}, "
                          f"sop {int(self.dut.tl_tx_d_sop.value)}, header lane {header_valid}, "
                          f"rst_n {int(self.dut.rst_n.value)})")

    def check_reserved(self, word, cycle):
        if reserved_bits(word):
            self.env.fail(f"reserved header bits set at cycle {cycle}")

    def next_order(self):
        self.tx_order += 1
        return self.tx_order

    def take_credits(self, vc, beats, cycle):
        if self.tx_credits[vc] < beats:
            self.env.fail(f"VC {vc} message of {beats} beats sent with {self.tx_credits[vc]} credits "
                          f"at cycle {cycle}")
        self.tx_credits[vc] -= beats

    def sample_data_beat(self, cycle):
        dut = self.dut
        sop = int(dut.tl_tx_d_sop.value)
        eop = int(dut.tl_tx_d_eop.value)
        vc = int(dut.tl_tx_d_vc.value)
        data = int(dut.tl_tx_d_data.value)
        strobe = int(dut.tl_tx_d_be.value)
        self.tx_beats[vc] += 1
        if sop:
            if self.tx_open is not None:
                self.env.fail(f"new message started inside another on the TX data lane at cycle {cycle}")
            word = int(dut.tl_tx_d_hdr.value)
            header = Header.unpack(word)
            self.check_reserved(word, cycle)
            if message_vc(header) != vc:
                self.env.fail(f"type {header.mtype} sent on VC {vc} at cycle {cycle}")
            if header.mtype in (MsgType.RD_REQ, MsgType.DRAIN_MARKER):
                self.env.fail(f"header-only type {header.mtype} on the TX data lane at cycle {cycle}")
            self.take_credits(vc, message_credits(header), cycle)
            message = Message(header, [], vc, cycle, self.next_order(), raw_header=word)
            self.tx_open = message
            if vc == 0:
                self.vc0_pending.append(message)
            else:
                self.env.fail(f"VC 1 message from the requester build at cycle {cycle}")
        message = self.tx_open
        if message is None:
            self.env.fail(f"TX data beat without sop at cycle {cycle}")
            return
        if vc != message.vc:
            self.env.fail(f"VC changed inside a message at cycle {cycle}")
        message.beats.append((data, strobe))
        expected = max(1, message_beats(message.header))
        if eop != (len(message.beats) == expected):
            self.env.fail(f"eop={eop} on beat {len(message.beats)} of a {expected}-beat message at cycle {cycle}")
        if eop or len(message.beats) >= expected:
            message.complete = True
            self.tx_open = None

    def deliver(self, cycle):
        # VC 0 keeps the order of first beats, so a finished header-lane
        # message waits behind a write that started before it
        while self.vc0_pending and self.vc0_pending[0].complete:
            message = self.vc0_pending.popleft()
            self.credit_pipe.append((cycle + self.credit_latency, 0, message_credits(message.header)))
            for listener in self.tx_listeners:
                listener(message, cycle + self.deliver_latency)
