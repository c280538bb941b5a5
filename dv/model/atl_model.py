"""Transaction-level reference model of the Ashtabula-TL requester."""

from collections import deque
from dataclasses import dataclass, field

from atl_defs import (
    BEAT_BYTES,
    BURST_INCR,
    DUE_AGE,
    EPOCHS_PER_TIMEOUT,
    GEN_MOD,
    MAX_BEATS,
    NUM_DEST,
    NUM_IDS,
    NUM_TAGS,
    PAGE_BYTES,
    REMOTE_CODE,
    SWEEP_WORDS,
    DestState,
    ErrCode,
    LinkState,
    MsgType,
    RspStatus,
    Verdict,
    axi_resp_of,
)


class ModelError(AssertionError):
    pass


# AR or last W handshake to allocation with nothing stalled (interface
# specification, section When a request is judged). The timeout window starts
# at allocation, so an abort reaches AXI no sooner than this after T.
ALLOCATION_AFTER_HANDSHAKE = 6


@dataclass
class Config:
    aperture_base: int = 0
    window_shift: int = 30
    session_valid: bool = False
    session: int = 0
    timebase_div: int = 1
    epoch_ticks: list = field(default_factory=lambda: [105] * 4)
    suspect_threshold: int = 2
    fail_threshold: int = 4
    src_node: int = 0

    def epoch_cycles(self, tclass):
        return self.epoch_ticks[tclass] * self.timebase_div

    def timeout_cycles(self, tclass):
        return EPOCHS_PER_TIMEOUT * self.epoch_cycles(tclass)


@dataclass
class Request:
    serial: int
    write: bool
    axi_id: int
    addr: int
    axlen: int
    size: int = 6
    burst: int = BURST_INCR
    lock: int = 0
    prot: int = 0
    accept_cycle: int = 0
    wdata: list = field(default_factory=list)
    wstrb: list = field(default_factory=list)
    session_epoch: int = 0

    local_codes: frozenset = frozenset()
    link: bool = False
    dest: int = None
    offset: int = None
    tclass: int = 0

    tag: int = None
    gen: int = None
    send_cycle: int = None
    response: object = None
    response_data: list = None
    response_cycle: int = None
    racing: bool = False
    dest_failed_cycle: int = None
    completed: bool = False
    code: int = None
    complete_cycle: int = None

    @property
    def beats(self):
        return self.axlen + 1

    @property
    def issue_cycle(self):
        return self.accept_cycle


@dataclass
class TagEntry:
    state: LinkState = LinkState.FREE
    gen: int = 0
    request: Request = None
    return_busy: bool = False
    releasable: bool = False


@dataclass
class DestEntry:
    state: DestState = DestState.HEALTHY
    strikes: int = 0
    changed_cycle: int = 0


class CounterRange:
    """A count the model knows only within bounds, because a race decides it."""

    def __init__(self):
        self.low = 0
        self.high = 0

    def add(self, certain):
        self.high += 1
        if certain:
            self.low += 1

    def holds(self, value):
        return self.low <= value <= self.high

    def __repr__(self):
        return f"[{self.low}, {self.high}]" if self.low != self.high else str(self.low)


COUNTED_VERDICTS = {
    Verdict.CLAIM: "rsp_claimed",
    Verdict.LATE: "rsp_late",
    Verdict.STALE: "rsp_stale",
    Verdict.DUPLICATE: "rsp_duplicate",
    Verdict.MALFORMED: "rsp_malformed",
}


class RequesterModel:
    """Follows every accepted AXI request through its tag's life and predicts what AXI sees.

    The model learns tag numbers from the link (the block picks them), judges
    each response the remote node sends by the rules of the table, and checks
    every AXI completion against the request at the head of its ID's list.
    Where a race decides the outcome (a response near its timeout), it keeps
    the set of permitted outcomes and settles it when the completion arrives.
    """

    def __init__(self, config=None, strict_generation=True):
        self.cfg = config or Config()
        self.strict_generation = strict_generation
        self.address_map = {}
        self.class_of_id = [0] * NUM_IDS
        self.serial = 0
        self.session_epoch = 0
        self.counters = {name: CounterRange() for name in
                         ("rsp_claimed", "rsp_late", "rsp_stale", "rsp_duplicate", "rsp_malformed",
                          "local_unsupported", "local_decode", "local_dest_failed",
                          "local_tags_quarantined", "inbound_dropped")}
        self.history = []
        self.reset(0)

    # Reset and configuration

    def reset(self, cycle):
        # Reset clears every map VALID bit and puts every ID in class 0
        self.address_map = {}
        self.class_of_id = [0] * NUM_IDS
        self.tags = [TagEntry() for _ in range(NUM_TAGS)]
        self.quarantined = 0
        self.dests = [DestEntry() for _ in range(NUM_DEST)]
        self.cfg.session_valid = False
        self.order = {}
        self.unsent = deque()
        self.session_epoch += 1
        self.dropped_at_reset = []
        self.not_sent_seen = False

    def reset_counters(self):
        for counter in self.counters.values():
            counter.low = counter.high = 0

    def write_session(self, session):
        self.cfg.session = session & 0xF
        self.cfg.session_valid = True

    def write_map(self, window, valid, dest):
        self.address_map[window] = (bool(valid), dest)

    def set_class(self, axi_id, tclass):
        self.class_of_id[axi_id] = tclass

    def set_dest_state(self, dest, state, cycle):
        self.dests[dest].state = DestState(state)
        self.dests[dest].changed_cycle = cycle

    # Request checks and decode

    @staticmethod
    def supported(axlen, size, burst, addr):
        if burst != BURST_INCR or size != 6 or axlen >= MAX_BEATS:
            return False
        if addr % BEAT_BYTES:
            return False
        return (addr % PAGE_BYTES) + (axlen + 1) * BEAT_BYTES <= PAGE_BYTES

    def decode(self, addr):
        base = self.cfg.aperture_base
        if addr < base:
            return None
        offset = addr - base
        window = offset >> self.cfg.window_shift
        if window >= NUM_DEST:
            return None
        valid, dest = self.address_map.get(window, (False, 0))
        if not valid:
            return None
        return dest, offset & ((1 << self.cfg.window_shift) - 1)

    def quarantined_count(self):
        return self.quarantined

    def set_state(self, entry, state):
        self.quarantined += int(state == LinkState.QUARANTINED) - int(entry.state == LinkState.QUARANTINED)
        entry.state = state

    def accept(self, write, axi_id, addr, axlen, size=6, burst=BURST_INCR, lock=0, prot=0,
               cycle=0, wdata=None, wstrb=None):
        """An AR, or an AW with all its W beats, was accepted on AXI."""
        self.serial += 1
        request = Request(self.serial, write, axi_id, addr, axlen, size, burst, lock, prot, cycle,
                          list(wdata or []), list(wstrb or []), self.session_epoch)
        request.tclass = self.class_of_id[axi_id]
        self.order.setdefault((write, axi_id), deque()).append(request)

        if not self.supported(axlen, size, burst, addr):
            request.local_codes = frozenset({ErrCode.UNSUPPORTED})
            self.counters["local_unsupported"].add(True)
            return request
        target = self.decode(addr)
        if target is None:
            request.local_codes = frozenset({ErrCode.DECODE})
            self.counters["local_decode"].add(True)
            return request
        request.dest, request.offset = target

        state = self.dests[request.dest].state
        if state in (DestState.FAILED, DestState.DRAINING):
            request.local_codes = frozenset({ErrCode.DEST_FAILED})
            self.counters["local_dest_failed"].add(True)
            return request
        if self.quarantined_count() == NUM_TAGS:
            request.local_codes = frozenset({ErrCode.TAGS_QUARANTINED})
            self.counters["local_tags_quarantined"].add(True)
            return request

        request.link = True
        self.unsent.append(request)
        return request

    # Link transmit

    def on_transmit(self, header, data_beats, cycle):
        """A request message left on the link; returns the request it carries."""
        write = header.mtype == MsgType.WR_REQ
        if header.mtype not in (MsgType.RD_REQ, MsgType.WR_REQ):
            raise ModelError(f"unexpected message type {header.mtype} on the request path")

        request = None
        for candidate in self.unsent:
            if (candidate.write == write and candidate.dest == header.dst
                    and candidate.offset == header.addr and candidate.axlen == header.len):
                request = candidate
                break
        if request is None:
            raise ModelError(f"link request with no accepted AXI request: {header}")
        self.unsent.remove(request)

        problems = []
        if not self.cfg.session_valid:
            problems.append("sent while the session is invalid")
        elif header.session != self.cfg.session:
            problems.append(f"session {header.session} instead of {self.cfg.session}")
        if header.src != self.cfg.src_node:
            problems.append(f"source {header.src} instead of {self.cfg.src_node}")
        if header.tclass != request.tclass:
            problems.append(f"class {header.tclass} instead of {request.tclass}")
        if header.prot != request.prot:
            problems.append(f"prot {header.prot} instead of {request.prot}")
        if header.status != 0 or header.marker != 0:
            problems.append("status or marker set on a request")

        entry = self.tags[header.tag]
        reusable = entry.state == LinkState.FREE or (entry.state == LinkState.QUARANTINED and entry.releasable)
        if not reusable or entry.return_busy:
            problems.append(f"tag {header.tag} reused while {entry.state.name}"
                            f"{' with its return busy' if entry.return_busy else ''}")
        expected_gen = (entry.gen + 1) % GEN_MOD
        if self.strict_generation and not self.not_sent_seen and header.gen != expected_gen:
            problems.append(f"generation {header.gen} instead of {expected_gen} on tag {header.tag}")
        elif header.gen == entry.gen and entry.request is not None:
            problems.append(f"generation {header.gen} repeated on tag {header.tag}")

        if write:
            if len(data_beats) != request.beats:
                problems.append(f"{len(data_beats)} data beats for a {request.beats}-beat write")
            for index, (data, strobe) in enumerate(data_beats[:request.beats]):
                if index < len(request.wdata):
                    if data_with_strobe(data, strobe) != data_with_strobe(request.wdata[index], request.wstrb[index]) \
                            or strobe != request.wstrb[index]:
                        problems.append(f"write data beat {index} differs from AXI W")

        if problems:
            raise ModelError(f"request {request.serial} (id {request.axi_id}, addr {request.addr:#x}): "
                             + "; ".join(problems))

        self.set_state(entry, LinkState.OUTSTANDING)
        entry.gen = header.gen
        entry.request = request
        entry.return_busy = True
        entry.releasable = False
        request.tag = header.tag
        request.gen = header.gen
        request.send_cycle = cycle
        return request

    # Link receive

    def judge(self, header, cycle, fits=True, broken=False):
        """Permitted verdicts for a response message the remote node sent.

        The rows of the outcome table apply from the top: an unknown type or broken framing is malformed, a
        generation or session that differs is stale, an outstanding tag is claimed when source, type and
        length fit, a quarantined tag is late whenever the source matches, and any other tag is a duplicate.
        """
        entry = self.tags[header.tag]
        if broken or header.mtype not in (MsgType.RD_RSP, MsgType.WR_RSP):
            return {Verdict.MALFORMED}
        session_ok = self.cfg.session_valid and header.session == self.cfg.session
        if not session_ok or header.gen != entry.gen:
            return {Verdict.STALE}
        request = entry.request
        source_ok = request is not None and header.src == request.dest
        if entry.state == LinkState.OUTSTANDING:
            if not (fits and source_ok):
                return {Verdict.MALFORMED}
            if request.racing or self.may_have_timed_out(request, cycle) or request.dest_failed_cycle is not None:
                return {Verdict.CLAIM, Verdict.LATE}
            return {Verdict.CLAIM}
        if entry.state == LinkState.QUARANTINED:
            return {Verdict.LATE} if source_ok else {Verdict.MALFORMED}
        verdicts = {Verdict.DUPLICATE}
        if request is not None and not entry.return_busy:
            # The tag may already be allocated again under a new generation
            verdicts.add(Verdict.STALE)
        return verdicts

    def may_have_timed_out(self, request, cycle):
        return cycle - request.issue_cycle >= self.cfg.timeout_cycles(request.tclass)

    def may_complete_timed_out(self, request, cycle):
        return cycle - request.issue_cycle >= self.cfg.timeout_cycles(request.tclass) + ALLOCATION_AFTER_HANDSHAKE

    def response_fits(self, header, data_beats):
        request = self.tags[header.tag].request
        if request is None:
            return False
        if request.write:
            return header.mtype == MsgType.WR_RSP and data_beats == 1
        if header.mtype != MsgType.RD_RSP:
            return False
        if header.status != RspStatus.OKAY:
            return data_beats == 1
        return header.len == request.axlen and data_beats == request.beats

    def on_response(self, header, data_beats, cycle, fits=None):
        """The remote node put a response on the link; returns the permitted verdicts."""
        if fits is None:
            fits = self.response_fits(header, len(data_beats))
        verdicts = self.judge(header, cycle, fits, broken=len(data_beats) > MAX_BEATS)
        certain = len(verdicts) == 1
        for verdict in verdicts:
            self.counters[COUNTED_VERDICTS[verdict]].add(certain)

        entry = self.tags[header.tag]
        if Verdict.CLAIM in verdicts:
            request = entry.request
            request.response = header
            request.response_data = list(data_beats)
            request.response_cycle = cycle
            request.racing = Verdict.LATE in verdicts
            self.set_state(entry, LinkState.FREE)
            self.dests[request.dest].strikes = 0
        elif verdicts == {Verdict.LATE}:
            self.set_state(entry, LinkState.FREE)
            entry.releasable = False
        return verdicts

    def on_inbound_request(self):
        self.counters["inbound_dropped"].add(True)

    # Destination health

    def force_fail(self, dest, cycle):
        self.dests[dest].state = DestState.FAILED
        self.dests[dest].changed_cycle = cycle
        for entry in self.tags:
            request = entry.request
            if request is not None and request.dest == dest and entry.state == LinkState.OUTSTANDING:
                request.dest_failed_cycle = cycle
        for request in self.unsent:
            if request.dest == dest:
                request.dest_failed_cycle = cycle

    def drain_answered(self, dest):
        for entry in self.tags:
            if entry.state == LinkState.QUARANTINED and entry.request is not None and entry.request.dest == dest:
                entry.releasable = True

    def drain_done(self, dest, cycle):
        self.drain_answered(dest)
        for entry in self.tags:
            if entry.releasable:
                self.set_state(entry, LinkState.FREE)
                entry.releasable = False
        self.dests[dest].state = DestState.HEALTHY
        self.dests[dest].strikes = 0
        self.dests[dest].changed_cycle = cycle

    # AXI completion

    def expected_codes(self, request, cycle):
        if not request.link:
            return set(request.local_codes)
        codes = set()
        if request.response is not None:
            codes.add(REMOTE_CODE[RspStatus(request.response.status)])
            if not request.racing:
                return codes
        aborted_read = ErrCode.READ_TIMEOUT if not request.write else ErrCode.WRITE_UNKNOWN
        walk_code = ErrCode.DEST_ABORT_READ if not request.write else ErrCode.DEST_ABORT_WRITE_UNKNOWN
        if self.may_complete_timed_out(request, cycle):
            codes.add(ErrCode.NOT_SENT if request.send_cycle is None else aborted_read)
            if request.send_cycle is None:
                # A grant can win over the abort in its own cycle
                codes.add(aborted_read)
        if request.dest_failed_cycle is not None:
            codes.add(ErrCode.NOT_SENT)
            if request.send_cycle is not None:
                codes.add(walk_code)
        return codes

    def on_completion(self, write, axi_id, code, resp, data_beats, cycle):
        """A whole R burst or a B response was accepted on AXI; returns the request it completes."""
        queue = self.order.get((write, axi_id))
        channel = "B" if write else "R"
        if not queue:
            raise ModelError(f"{channel} on id {axi_id} with no request outstanding on that id")
        request = queue.popleft()
        codes = self.expected_codes(request, cycle)
        where = f"{channel} id {axi_id} request {request.serial} addr {request.addr:#x}"

        if code not in codes:
            names = ", ".join(sorted(ErrCode(c).name for c in codes)) or "nothing yet"
            raise ModelError(f"{where}: code {safe_name(code)}, expected {names}")
        if resp != axi_resp_of(code):
            raise ModelError(f"{where}: resp {resp} does not match code {safe_name(code)}")
        if not write:
            if len(data_beats) != request.beats:
                raise ModelError(f"{where}: {len(data_beats)} R beats, expected {request.beats}")
            if code == ErrCode.NONE and request.response is not None:
                expected = request.response_data
                for index, data in enumerate(data_beats):
                    if index >= len(expected) or data != expected[index]:
                        raise ModelError(f"{where}: R beat {index} data differs from the response "
                                         f"of tag {request.tag} generation {request.gen}")

        request.completed = True
        request.code = code
        request.complete_cycle = cycle
        self.history.append(request)
        if code == ErrCode.NOT_SENT:
            self.not_sent_seen = True
            if request.tag is not None:
                raise ModelError(f"{where}: NOT_SENT for a request that was sent as tag {request.tag}")
            if request in self.unsent:
                self.unsent.remove(request)
        if request.link and request.send_cycle is None and code != ErrCode.NOT_SENT:
            raise ModelError(f"{where}: completed with {safe_name(code)} before it was sent")

        if request.tag is not None:
            entry = self.tags[request.tag]
            entry.return_busy = False
            if code in (ErrCode.READ_TIMEOUT, ErrCode.WRITE_UNKNOWN, ErrCode.DEST_ABORT_READ,
                        ErrCode.DEST_ABORT_WRITE_UNKNOWN):
                if request.racing and request.response is not None:
                    # The abort won the race and the response released the tag as a late one
                    self.set_state(entry, LinkState.FREE)
                else:
                    self.set_state(entry, LinkState.QUARANTINED)
                if code in (ErrCode.READ_TIMEOUT, ErrCode.WRITE_UNKNOWN):
                    self.add_strike(request.dest, cycle)
            elif request.response is None:
                raise ModelError(f"{where}: completed with {safe_name(code)} and no response was sent")
        return request

    def add_strike(self, dest, cycle):
        entry = self.dests[dest]
        entry.strikes = min(entry.strikes + 1, 15)
        if entry.state in (DestState.HEALTHY, DestState.SUSPECT):
            if self.cfg.fail_threshold and entry.strikes >= self.cfg.fail_threshold:
                self.force_fail(dest, cycle)
            elif self.cfg.suspect_threshold and entry.strikes >= self.cfg.suspect_threshold:
                entry.state = DestState.SUSPECT

    # End of test

    def outstanding(self):
        return [request for queue in self.order.values() for request in queue]

    def tags_in_use(self):
        return [tag for tag, entry in enumerate(self.tags)
                if entry.state != LinkState.FREE or entry.return_busy]

    def check_counters(self, read_values):
        wrong = []
        for name, value in read_values.items():
            if name in self.counters and not self.counters[name].holds(value):
                wrong.append(f"{name} is {value}, model {self.counters[name]}")
        return wrong


def data_with_strobe(data, strobe):
    mask = 0
    for byte in range(64):
        if (strobe >> byte) & 1:
            mask |= 0xFF << (8 * byte)
    return data & mask


def safe_name(code):
    try:
        return ErrCode(code).name
    except ValueError:
        return f"code {code}"


def timeout_window(cfg, tclass):
    """Cycles after issue between which a request with no response must complete."""
    period = cfg.timeout_cycles(tclass)
    return period, period + period // 4


def latest_detection(cfg, tclass):
    """Cycle count after issue by which the sweep has found a due entry."""
    return DUE_AGE * cfg.epoch_cycles(tclass) + SWEEP_WORDS
