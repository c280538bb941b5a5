"""Transaction-level model of the reorder buffer's AXI return behaviour."""

from collections import deque
from dataclasses import dataclass, field

ERR_NONE = 0
ERR_UNSUPPORTED = 1
ERR_DECODE = 2
ERR_DEST_FAILED = 3
ERR_TAGS_QUARANTINED = 4
ERR_NOT_SENT = 5
ERR_READ_TIMEOUT = 6
ERR_WRITE_UNKNOWN = 7
ERR_DEST_ABORT_READ = 8
ERR_DEST_ABORT_WRITE_UNKNOWN = 9
ERR_REMOTE_SLVERR = 10
ERR_REMOTE_DECERR = 11
ERR_REMOTE_TIMEOUT = 12

AXI_OKAY = 0
AXI_SLVERR = 2
AXI_DECERR = 3


def axi_resp_of(code):
    if code == ERR_NONE:
        return AXI_OKAY
    if code in (ERR_DECODE, ERR_REMOTE_DECERR):
        return AXI_DECERR
    return AXI_SLVERR


class ModelError(AssertionError):
    pass


@dataclass
class Token:
    token: int
    axi_id: int
    write: bool
    beats: int
    reserve: bool
    code: int | None = None
    prio: bool = False
    data: dict = field(default_factory=dict)
    sent_beats: int = 0
    append_cycle: int = 0
    complete_cycle: int | None = None
    finish_cycle: int | None = None


class RobModel:
    """Per-ID order, beat contents, reservation and returns, as seen at the ports.

    Same-ID responses leave in append order, reads and writes separately. A read
    returns beats+1 beats of its stored data, or error beats with the code on
    RUSER. Every link token's last beat or B is followed by exactly one return
    done, and a local token becomes free again.
    """

    def __init__(self, num_tags=512, num_slots=512):
        self.num_tags = num_tags
        self.num_slots = num_slots
        self.reset()

    def reset(self):
        self.tokens = {}
        self.lists = {}
        self.reserved = 0
        self.returns_owed = {}
        self.finished = []

    def is_link(self, token):
        return token < self.num_tags

    # Stimulus side
    def append(self, token, axi_id, write, beats, reserve, cycle):
        if token in self.tokens:
            raise ModelError(f"token {token} appended while still in use")
        if reserve:
            if self.reserved + beats > self.num_slots:
                raise ModelError("reservation exceeds the data slots")
            self.reserved += beats
        tok = Token(token, axi_id, write, beats, reserve, append_cycle=cycle)
        self.tokens[token] = tok
        self.lists.setdefault((write, axi_id), deque()).append(tok)

    def data_beat(self, tag, beat, data):
        tok = self.tokens[tag]
        if tok.write or tok.code is not None:
            raise ModelError(f"data beat for token {tag} that takes none")
        tok.data[beat] = data

    def complete(self, token, code, prio, cycle):
        tok = self.tokens[token]
        if tok.code is not None:
            raise ModelError(f"token {token} completed twice")
        tok.code = code
        tok.prio = prio
        tok.complete_cycle = cycle

    # Checking side
    def _head(self, write, axi_id):
        queue = self.lists.get((write, axi_id))
        if not queue:
            raise ModelError(f"{'B' if write else 'R'} on ID {axi_id} with nothing outstanding")
        tok = queue[0]
        if tok.code is None:
            raise ModelError(
                f"{'B' if write else 'R'} on ID {axi_id} for token {tok.token} before its completion")
        return tok

    def r_beat(self, rid, rdata, rresp, ruser, rlast, cycle):
        tok = self._head(False, rid)
        beat = tok.sent_beats
        if tok.code == ERR_NONE:
            expect = tok.data.get(beat)
            if expect is None:
                raise ModelError(f"token {tok.token} beat {beat} was never written")
            if rdata != expect:
                raise ModelError(f"token {tok.token} beat {beat} data mismatch")
        if rresp != axi_resp_of(tok.code) or ruser != tok.code:
            raise ModelError(
                f"token {tok.token} beat {beat}: resp {rresp} user {ruser}, code {tok.code}")
        last = beat == tok.beats - 1
        if bool(rlast) != last:
            raise ModelError(f"token {tok.token} beat {beat}: rlast {rlast}, expected {last}")
        tok.sent_beats += 1
        if tok.reserve:
            self.reserved -= 1
        if last:
            self._finish(tok, cycle)
        return tok

    def b_resp(self, bid, bresp, buser, cycle):
        tok = self._head(True, bid)
        if bresp != axi_resp_of(tok.code) or buser != tok.code:
            raise ModelError(f"token {tok.token}: bresp {bresp} buser {buser}, code {tok.code}")
        self._finish(tok, cycle)
        return tok

    def _finish(self, tok, cycle):
        self.lists[(tok.write, tok.axi_id)].popleft()
        del self.tokens[tok.token]
        tok.finish_cycle = cycle
        self.finished.append(tok)
        if self.is_link(tok.token):
            self.returns_owed[tok.token] = cycle

    def return_done(self, tag):
        if tag not in self.returns_owed:
            raise ModelError(f"return done for tag {tag} that owes none")
        return self.returns_owed.pop(tag)

    def idle(self):
        return not self.tokens and not self.returns_owed
