import logging
import random
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "tb"))

from atl_defs import Header, MsgType, RspStatus  # noqa: E402
from atl_link_model import LinkModel, Message  # noqa: E402
from atl_remote_node import FULL_STROBE, Behavior, RemoteNode, initial_data  # noqa: E402


class Signal:
    def __init__(self, value=0):
        self.value = value


class FakePort:
    def __getattr__(self, name):
        signal = Signal()
        setattr(self, name, signal)
        return signal


class FakeEnv:
    def __init__(self):
        self.errors = []
        self.log = logging.getLogger("test")

    def fail(self, message):
        self.errors.append(message)


def idle_tx(dut):
    dut.tl_tx_d_valid.value = 0
    dut.tl_tx_h_valid.value = 0


def make_link(tx_depth=(8, 8)):
    dut = FakePort()
    env = FakeEnv()
    link = LinkModel(dut, env, tx_depth, random.Random(1))
    delivered = []
    link.tx_listeners.append(lambda message, cycle: delivered.append(message))
    dut.tl_ready.value = 1
    idle_tx(dut)
    return dut, env, link, delivered


def settle(dut, link, cycles, start=0):
    for cycle in range(start, start + cycles):
        link.drive(cycle)
        link.sample(cycle)


def test_credits_and_vc0_order():
    dut, env, link, delivered = make_link()
    settle(dut, link, 6)
    assert link.tx_credits == [8, 8]

    write = Header(mtype=MsgType.WR_REQ, tag=1, len=1)
    read = Header(mtype=MsgType.RD_REQ, tag=2)
    dut.tl_tx_d_valid.value, dut.tl_tx_d_sop.value, dut.tl_tx_d_eop.value = 1, 1, 0
    dut.tl_tx_d_vc.value, dut.tl_tx_d_hdr.value = 0, write.pack()
    dut.tl_tx_d_data.value, dut.tl_tx_d_be.value = 5, FULL_STROBE
    dut.tl_tx_h_valid.value, dut.tl_tx_h_hdr.value = 1, read.pack()
    link.sample(10)
    assert link.tx_credits[0] == 5
    assert delivered == []

    dut.tl_tx_d_sop.value, dut.tl_tx_d_eop.value, dut.tl_tx_d_data.value = 0, 1, 6
    dut.tl_tx_h_valid.value = 0
    link.sample(11)
    assert [message.header.tag for message in delivered] == [1, 2]
    assert delivered[0].beats == [(5, FULL_STROBE), (6, FULL_STROBE)]
    assert env.errors == []


def test_overdraw_is_caught():
    dut, env, link, _ = make_link(tx_depth=(1, 1))
    settle(dut, link, 3)
    dut.tl_tx_d_valid.value, dut.tl_tx_d_sop.value, dut.tl_tx_d_eop.value = 1, 1, 0
    dut.tl_tx_d_hdr.value = Header(mtype=MsgType.WR_REQ, len=3).pack()
    link.sample(5)
    assert any("credits" in error for error in env.errors)


def test_rx_respects_credits_and_depth():
    dut, env, link, _ = make_link()
    dut.tl_rx_credit_vc1.value = 2
    link.sample(0)
    dut.tl_rx_credit_vc1.value = 0
    response = Header(mtype=MsgType.RD_RSP, len=3)
    link.send(Message(response, [(index, FULL_STROBE) for index in range(4)], 1))
    link.drive(1)
    assert dut.lk_rx_d_valid.value == 0
    dut.tl_rx_credit_vc1.value = 2
    link.sample(1)
    dut.tl_rx_credit_vc1.value = 0
    beats = []
    for cycle in range(2, 8):
        link.drive(cycle)
        if dut.lk_rx_d_valid.value:
            beats.append((dut.lk_rx_d_sop.value, dut.lk_rx_d_eop.value, dut.lk_rx_d_data.value))
        link.sample(cycle)
    assert beats == [(1, 0, 0), (0, 0, 1), (0, 0, 2), (0, 1, 3)]

    for cycle in range(40):
        dut.tl_rx_credit_vc1.value = 2
        link.sample(20 + cycle)
    assert any("exceed" in error for error in env.errors)


def test_remote_memory_and_order():
    env = FakeEnv()
    remote = RemoteNode(env, random.Random(3))
    remote.behavior[10] = Behavior(latency=(50, 50))
    remote.behavior[11] = Behavior(latency=(5, 5))
    write = Header(mtype=MsgType.WR_REQ, tag=1, gen=2, session=3, src=0x15, dst=10, addr=0x80)
    strobe = 0xF
    remote.on_request(Message(write, [(0xAABBCCDD, strobe)], 0), 0)
    read = Header(mtype=MsgType.RD_REQ, tag=2, gen=1, session=3, src=0x15, dst=10, addr=0x80, len=1)
    remote.on_request(Message(read, [], 0), 1)
    other = Header(mtype=MsgType.RD_REQ, tag=3, gen=1, session=3, src=0x15, dst=11, addr=0x0)
    remote.on_request(Message(other, [], 0), 2)

    sent = []

    class Sink:
        def send(self, message):
            sent.append(message)

    for cycle in range(200):
        remote.tick(cycle, Sink())
    assert [message.header.tag for message in sent] == [3, 1, 2]
    first_beat = sent[2].beats[0][0]
    mask = 0xFFFFFFFF
    assert first_beat & mask == 0xAABBCCDD
    assert first_beat >> 32 == initial_data(10, 0x80) >> 32
    assert sent[2].beats[1][0] == initial_data(10, 0xC0)
    assert sent[1].header.mtype == MsgType.WR_RSP and sent[1].header.src == 10


def test_remote_error_status_has_one_beat():
    remote = RemoteNode(FakeEnv(), random.Random(4))
    remote.behavior[7] = Behavior(latency=(1, 1), status=RspStatus.SLVERR)
    remote.on_request(Message(Header(mtype=MsgType.RD_REQ, dst=7, len=3), [], 0), 0)
    sent = []

    class Sink:
        def send(self, message):
            sent.append(message)

    remote.tick(5, Sink())
    assert len(sent) == 1 and len(sent[0].beats) == 1 and sent[0].header.status == RspStatus.SLVERR
