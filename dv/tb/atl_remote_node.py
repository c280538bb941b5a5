"""Remote nodes behind the link: memory per destination, latency, and misbehaviour on demand."""

import hashlib
import heapq
from dataclasses import dataclass

from atl_defs import BEAT_BYTES, Header, MsgType, RspStatus
from atl_link_model import Message

FULL_STROBE = (1 << 64) - 1


@dataclass
class Behavior:
    latency: tuple = (20, 80)
    silent: bool = False
    hold: int = 0
    status: RspStatus = RspStatus.OKAY
    duplicate: float = 0.0
    stale: float = 0.0
    malformed: float = 0.0


def initial_data(dest, addr):
    seed = f"{dest}:{addr:x}".encode()
    return int.from_bytes(hashlib.blake2b(seed, digest_size=BEAT_BYTES).digest(), "little")


def merge(old, new, strobe):
    if strobe == FULL_STROBE:
        return new
    mask = 0
    for byte in range(BEAT_BYTES):
        if (strobe >> byte) & 1:
            mask |= 0xFF << (8 * byte)
    return (old & ~mask) | (new & mask)


class RemoteNode:
    """Answers every destination's requests; per destination in order, across destinations not."""

    def __init__(self, env, rng):
        self.env = env
        self.rng = rng
        self.memory = {}
        self.behavior = {}
        self.default = Behavior()
        self.schedule = []
        self.sequence = 0
        self.last_release = {}
        self.held = {}
        self.requests_seen = 0
        self.poison_serial = 0

    def behavior_of(self, dest):
        return self.behavior.get(dest, self.default)

    def read_beat(self, dest, addr):
        return self.memory.get((dest, addr), None) if (dest, addr) in self.memory else initial_data(dest, addr)

    def on_request(self, message, cycle):
        header = message.header
        dest = header.dst
        behavior = self.behavior_of(dest)
        self.requests_seen += 1

        if header.mtype == MsgType.DRAIN_MARKER:
            answer = Header(mtype=MsgType.DRAIN_ANSWER, tag=header.tag, gen=header.gen, session=header.session,
                            src=dest, dst=header.src, marker=header.marker)
            response = Message(answer, [(0, 0)], 1)
            if behavior.silent:
                self.held.setdefault(dest, []).append(response)
            else:
                self.post(dest, response, cycle, behavior)
            return

        status = behavior.status
        if header.mtype == MsgType.WR_REQ:
            if status == RspStatus.OKAY:
                for index, (data, strobe) in enumerate(message.beats):
                    addr = header.addr + index * BEAT_BYTES
                    self.memory[(dest, addr)] = merge(self.read_beat(dest, addr), data, strobe)
            rsp_type = MsgType.WR_RSP
            beats = [(0, 0)]
        else:
            rsp_type = MsgType.RD_RSP
            if status == RspStatus.OKAY:
                beats = [(self.read_beat(dest, header.addr + index * BEAT_BYTES), FULL_STROBE)
                         for index in range(header.len + 1)]
            else:
                beats = [(0, 0)]

        reply = Header(mtype=rsp_type, tag=header.tag, gen=header.gen, session=header.session, src=dest,
                       dst=header.src, tclass=header.tclass, len=header.len, status=status)
        response = Message(reply, beats, 1, note="genuine")

        if behavior.silent:
            self.held.setdefault(dest, []).append(response)
            return

        if self.rng.random() < behavior.stale:
            self.post(dest, self.stale_copy(response), cycle, behavior)
        if self.rng.random() < behavior.malformed:
            self.post(dest, self.malformed_copy(response), cycle, behavior)
        self.post(dest, response, cycle, behavior)
        if self.rng.random() < behavior.duplicate:
            duplicate = Message(reply, self.poison(len(beats)), 1, note="duplicate")
            self.post(dest, duplicate, cycle, behavior)

    def poison(self, count):
        self.poison_serial += 1
        return [(initial_data(0xFFFF, self.poison_serial * 8 + index), FULL_STROBE) for index in range(count)]

    def stale_copy(self, response):
        header = response.header
        if self.rng.random() < 0.5:
            changed = header.with_fields(gen=(header.gen - 1) % 16)
        else:
            changed = header.with_fields(session=header.session ^ 0x8)
        return Message(changed, self.poison(len(response.beats)), 1, note="stale")

    def malformed_copy(self, response):
        header = response.header
        choice = self.rng.randrange(3)
        if choice == 0:
            changed = header.with_fields(src=header.src ^ 0x200)
            beats = len(response.beats)
        elif choice == 1 and header.mtype == MsgType.RD_RSP and header.status == RspStatus.OKAY:
            changed = header.with_fields(len=(header.len + 1) % 4)
            beats = changed.len + 1
        else:
            changed = header.with_fields(mtype=MsgType.WR_RSP if header.mtype == MsgType.RD_RSP else MsgType.RD_RSP,
                                         len=0)
            beats = 1
        return Message(changed, self.poison(beats), 1, note="malformed")

    def post(self, dest, response, cycle, behavior):
        low, high = behavior.latency
        due = cycle + self.rng.randint(low, high) + behavior.hold
        due = max(due, self.last_release.get(dest, 0))
        self.last_release[dest] = due
        self.sequence += 1
        heapq.heappush(self.schedule, (due, self.sequence, response))

    def inject(self, response, cycle):
        self.sequence += 1
        heapq.heappush(self.schedule, (cycle, self.sequence, response))

    def release_held(self, dest, cycle, spacing=1):
        for index, response in enumerate(self.held.pop(dest, [])):
            self.inject(response, cycle + index * spacing)

    def tick(self, cycle, link):
        while self.schedule and self.schedule[0][0] <= cycle:
            _, _, response = heapq.heappop(self.schedule)
            link.send(response)

    def idle(self):
        return not self.schedule
