"""Unit tests of atl_timeout against a cycle model of the tag table."""

import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, Timer

NUM_TAGS = 512
WORDS = NUM_TAGS // 8
EPOCHS_TO_DUE = 33
SWEEP_SLACK = 8
# Cycle watchdog of every open-ended wait, far above any test's need
WATCHDOG_CYCLES = 100_000

ABORT_TIMEOUT = 0
ABORT_DEST = 1
RELEASE_DRAIN = 2
WALK_ABORT = 0
WALK_RELEASE = 1

LIVE = "live"
QUARANTINED = "quarantined"
FREE = "free"


class Entry:
    def __init__(self, tag, cycle, write, length, dest, tclass):
        self.tag = tag
        self.cycle = cycle
        self.write = write
        self.length = length
        self.dest = dest
        self.tclass = tclass
        self.drops = 0


class Bench:
    """Drives atl_timeout once per cycle and plays the table's part.

    Inputs are applied at the falling edge. An allocation makes its tag live
    from the next cycle on, and an accepted abort quarantines it (or frees it,
    for a release) from the next cycle on, as the table does.
    """

    def __init__(self, dut, seed=1):
        self.dut = dut
        self.rng = random.Random(seed)
        self.cycle = 0
        self.state = {tag: FREE for tag in range(NUM_TAGS)}
        self.bits = {LIVE: 0, QUARANTINED: 0}
        self.rst_n = 0
        self.entries = {}
        self.events = []
        self.dones = []
        self.next_alloc = None
        self.next_walk = None
        self.next_changes = []
        self.accept = lambda lane, tag, kind: True
        self.epoch_cycles = [1] * 4

    async def start(self, timebase_div=1, epoch_ticks=(105, 105, 105, 105), clock=True):
        dut = self.dut
        if clock:
            Clock(dut.clk, 10, unit="ns").start()
        self.rst_n = 0
        dut.rst_n.value = 0
        dut.timebase_div.value = timebase_div
        value = 0
        for index, ticks in enumerate(epoch_ticks):
            value |= ticks << (16 * index)
        dut.epoch_ticks.value = value
        self.epoch_cycles = [max(ticks, 1) * max(timebase_div, 1) for ticks in epoch_ticks]
        for name in ("alloc_valid", "alloc_tag", "alloc_write", "alloc_len", "alloc_dest",
                     "alloc_tclass", "live", "quarantined", "rd_accepted", "wr_accepted",
                     "walk_req_valid", "walk_req_dest", "walk_req_kind"):
            getattr(dut, name).value = 0
        for _ in range(4):
            await FallingEdge(dut.clk)
        self.rst_n = 1
        dut.rst_n.value = 1

    def set_state(self, tag, state):
        for name in (LIVE, QUARANTINED):
            self.bits[name] &= ~(1 << tag)
        if state in self.bits:
            self.bits[state] |= 1 << tag
        self.state[tag] = state

    def reset_table(self):
        for tag in range(NUM_TAGS):
            self.set_state(tag, FREE)
        self.entries = {}
        self.events = []
        self.dones = []

    def allocate(self, tag, write, length, dest, tclass):
        assert self.state[tag] == FREE
        self.next_alloc = (tag, write, length, dest, tclass)

    def claim(self, tag):
        self.next_changes.append((tag, FREE))

    def quarantine(self, tag):
        self.next_changes.append((tag, QUARANTINED))

    def request_walk(self, dest, kind):
        self.next_walk = (dest, kind)

    async def wait_for(self, condition, what, limit=WATCHDOG_CYCLES):
        for _ in range(limit):
            if condition():
                return
            await self.step()
        raise AssertionError(f"{what} not seen within {limit} cycles")

    async def step(self):
        dut = self.dut
        await FallingEdge(dut.clk)
        dut.rst_n.value = self.rst_n

        # Allocation of this cycle
        if self.next_alloc is not None:
            tag, write, length, dest, tclass = self.next_alloc
            dut.alloc_valid.value = 1
            dut.alloc_tag.value = tag
            dut.alloc_write.value = write
            dut.alloc_len.value = length
            dut.alloc_dest.value = dest
            dut.alloc_tclass.value = tclass
            self.entries[tag] = Entry(tag, self.cycle, write, length, dest, tclass)
        else:
            dut.alloc_valid.value = 0

        if self.next_walk is not None:
            dut.walk_req_valid.value = 1
            dut.walk_req_dest.value = self.next_walk[0]
            dut.walk_req_kind.value = self.next_walk[1]
        else:
            dut.walk_req_valid.value = 0

        dut.live.value = self.bits[LIVE]
        dut.quarantined.value = self.bits[QUARANTINED]
        await Timer(1, unit="ns")

        # Lanes of this cycle
        updates = list(self.next_changes)
        responding = {tag for tag, _ in self.next_changes}
        for lane, prefix in ((0, "rd"), (1, "wr")):
            if int(getattr(dut, prefix + "_valid").value):
                tag = int(getattr(dut, prefix + "_tag").value)
                kind = int(getattr(dut, prefix + "_kind").value)
                # A response in the same cycle wins over the abort
                accepted = tag not in responding and bool(self.accept(lane, tag, kind))
                getattr(dut, prefix + "_accepted").value = int(accepted)
                self.events.append(dict(
                    cycle=self.cycle, lane=lane, tag=tag, kind=kind,
                    write=int(getattr(dut, prefix + "_write").value),
                    length=int(getattr(dut, prefix + "_len").value),
                    dest=int(getattr(dut, prefix + "_dest").value),
                    accepted=accepted, state=self.state[tag]))
                if accepted:
                    updates.append((tag, FREE if kind == RELEASE_DRAIN else QUARANTINED))
                elif tag in self.entries:
                    self.entries[tag].drops += 1
            else:
                getattr(dut, prefix + "_accepted").value = 0
        assert int(dut.evt_zero.value) == 1
        if int(dut.walk_done_valid.value):
            self.dones.append(dict(cycle=self.cycle, dest=int(dut.walk_done_dest.value),
                                   kind=int(dut.walk_done_kind.value)))

        # Table state for the next cycle
        if self.next_alloc is not None and self.rst_n:
            self.set_state(self.next_alloc[0], LIVE)
        for tag, state in updates:
            self.set_state(tag, state)
        self.next_alloc = None
        self.next_walk = None
        self.next_changes = []
        self.cycle += 1

    async def run(self, cycles):
        for _ in range(cycles):
            await self.step()

    def lane_load(self, lane, first, last):
        return sum(1 for event in self.events
                   if event["lane"] == lane and first < event["cycle"] < last)


def check_timeout_event(bench, event, entry):
    """An abort falls after T and by 33E plus one sweep, the lane backlog and any drops."""
    epoch = bench.epoch_cycles[entry.tclass]
    age = event["cycle"] - entry.cycle
    assert age > 32 * epoch, f"tag {entry.tag} aborted early, {age} cycles after issue"
    backlog = bench.lane_load(event["lane"], entry.cycle + 32 * epoch, event["cycle"])
    bound = EPOCHS_TO_DUE * epoch + (1 + entry.drops) * WORDS + SWEEP_SLACK + backlog
    assert age <= bound, f"tag {entry.tag} aborted {age} cycles after issue, bound {bound}"
    assert event["lane"] == entry.write
    assert event["write"] == entry.write
    assert event["length"] == entry.length
    assert event["dest"] == entry.dest


@cocotb.test()
async def test_timebase(dut):
    """Tick every timebase_div cycles (0 as 1) and epochs every epoch_ticks ticks."""
    for index, (divider, ticks) in enumerate(((1, 3), (0, 2), (3, 1), (5, 4))):
        bench = Bench(dut)
        await bench.start(timebase_div=divider, epoch_ticks=(ticks, ticks + 1, 1, 7),
                          clock=index == 0)
        await bench.run(20)
        start_epochs = [(int(dut.u_dut.epoch.value) >> (6 * c)) & 63 for c in range(4)]
        count = 0
        span = 600
        for _ in range(span):
            await bench.step()
            count += int(dut.tick.value)
        period = max(divider, 1)
        assert abs(count - span // period) <= 1, f"{count} ticks over {span} cycles at {divider}"
        for tclass, per_epoch in enumerate((ticks, ticks + 1, 1, 7)):
            now = (int(dut.u_dut.epoch.value) >> (6 * tclass)) & 63
            stepped = (now - start_epochs[tclass]) % 64
            expected = span // (period * per_epoch)
            assert abs(stepped - expected % 64) <= 1, f"class {tclass}: {stepped} epochs, {expected}"


@cocotb.test()
async def test_timeout_window(dut):
    """Random allocations over four classes time out inside the window."""
    bench = Bench(dut, seed=11)
    classes = (105, 131, 160, 210)
    await bench.start(timebase_div=1, epoch_ticks=classes)
    rng = bench.rng
    bench.accept = lambda lane, tag, kind: rng.random() > 0.1
    free = list(range(NUM_TAGS))
    rng.shuffle(free)
    claimed = {}
    horizon = 34 * max(classes) + 3000
    for cycle in range(horizon):
        if cycle < 1500 and free and rng.random() < 0.3:
            tag = free.pop()
            bench.allocate(tag, rng.randint(0, 1), rng.randint(0, 3), rng.randrange(1024),
                           rng.randrange(4))
        live = [tag for tag, state in bench.state.items() if state == LIVE]
        if live and rng.random() < 0.01:
            tag = rng.choice(live)
            if tag not in claimed:
                bench.claim(tag)
                claimed[tag] = bench.cycle
        await bench.step()

    accepted = {}
    for event in bench.events:
        assert event["kind"] == ABORT_TIMEOUT
        tag = event["tag"]
        assert tag not in claimed or event["cycle"] < claimed[tag], f"claimed tag {tag} aborted"
        check_timeout_event(bench, event, bench.entries[event["tag"]])
        if event["accepted"]:
            assert event["tag"] not in accepted, f"tag {event['tag']} aborted twice"
            accepted[event["tag"]] = event
    for tag, entry in bench.entries.items():
        if tag not in claimed:
            assert tag in accepted, f"tag {tag} never timed out"
    dut._log.info("%d timeouts, %d dropped and found again", len(accepted),
                  sum(1 for event in bench.events if not event["accepted"]))


@cocotb.test()
async def test_same_cycle_allocation(dut):
    """An allocation into the word being swept is never judged by the old entry."""
    bench = Bench(dut, seed=5)
    await bench.start(timebase_div=1, epoch_ticks=(105, 105, 105, 105))
    epoch = 105
    keeper = 0
    bench.accept = lambda lane, tag, kind: tag != keeper
    bench.allocate(keeper, 0, 0, 9, 0)
    await bench.step()
    trial_tags = [8 * word + slot for word, slot in ((3, 0), (17, 5), (30, 7), (45, 2),
                                                     (52, 3), (60, 6), (9, 1), (40, 4))]
    for tag in trial_tags:
        bench.allocate(tag, tag & 1, 1, 100 + tag, 0)
        await bench.step()
    await bench.run(20)
    for tag in trial_tags:
        bench.claim(tag)
        await bench.step()

    # Wait until the old entries are far past due, then reuse each tag as the
    # sweep reads its word (offsets -1, 0, +1 from the read cycle).
    await bench.run(35 * epoch)
    reuse = {}
    for index, tag in enumerate(trial_tags):
        offset = (-1, 0, 1)[index % 3]
        target = ((tag // 8) - offset) % WORDS
        for _ in range(3 * WORDS):
            run = int(dut.u_dut.sweep_run.value)
            word = int(dut.u_dut.sweep_word.value)
            if run and (word + 1) % WORDS == target:
                break
            await bench.step()
        else:
            assert False, "sweep never reached the word"
        bench.allocate(tag, tag & 1, 2, 200 + tag, 0)
        reuse[tag] = bench.cycle
        await bench.step()
    await bench.run(34 * epoch + 200)

    for tag in trial_tags:
        aborts = [event for event in bench.events if event["tag"] == tag and event["accepted"]]
        assert len(aborts) == 1, f"tag {tag}: {len(aborts)} aborts"
        check_timeout_event(bench, aborts[0], bench.entries[tag])
        assert aborts[0]["cycle"] > reuse[tag]


@cocotb.test()
async def test_marks_cleared(dut):
    """A tag that leaves live loses its timeout mark before it can be reused."""
    bench = Bench(dut, seed=7)
    epoch = 300
    await bench.start(timebase_div=1, epoch_ticks=(epoch,) * 4)
    tags = list(range(0, 192))
    for tag in tags:
        bench.allocate(tag, 0, 0, 3, 0)
        await bench.step()

    # Let one full pass mark the batch while the read lane works through it
    await bench.wait_for(lambda: bench.events, "first timeout event")
    await bench.run(WORDS + 4)
    emitted = {event["tag"] for event in bench.events}
    expired = int(dut.u_dut.expired_q.value)
    marked = [tag for tag in tags if (expired >> tag) & 1 and tag not in emitted]
    assert len(marked) >= 48, f"only {len(marked)} marks waiting"
    victims = marked[-48:]
    for tag in victims:
        bench.claim(tag)
    claim_cycle = bench.cycle
    await bench.step()
    await bench.step()
    reuse = {}
    for tag in victims:
        bench.allocate(tag, 1, 3, 77, 1)
        reuse[tag] = bench.cycle
        await bench.step()
    await bench.run(34 * epoch + 400)

    for tag in victims:
        aborts = [event for event in bench.events
                  if event["tag"] == tag and event["cycle"] > claim_cycle]
        assert len(aborts) == 1, f"tag {tag}: {len(aborts)} events"
        assert aborts[0]["cycle"] > reuse[tag]
        assert aborts[0]["write"] == 1 and aborts[0]["lane"] == 1
        check_timeout_event(bench, aborts[0], bench.entries[tag])
    for tag in tags:
        if tag not in victims:
            assert sum(1 for event in bench.events if event["tag"] == tag) == 1
            check_timeout_event(bench, next(event for event in bench.events
                                            if event["tag"] == tag), bench.entries[tag])


def sweep_word_now(bench):
    """Word read by the sweep in the cycle just stepped."""
    assert int(bench.dut.u_dut.sweep_run.value) == 1, "sweep not running"
    return int(bench.dut.u_dut.sweep_word.value)


def next_read_cycle(bench, word, lead=8):
    """First cycle at least lead cycles ahead in which the sweep reads word.

    The sweep moves one word per cycle while it runs, so the cycle follows
    from the word read in the cycle just stepped.
    """
    current = bench.cycle - 1
    ahead = (word - sweep_word_now(bench)) % WORDS
    while ahead < lead:
        ahead += WORDS
    return current + ahead


async def run_schedule(bench, actions, probes=None):
    """Steps through cycles that have actions before them or probes after them."""
    probes = probes or {}
    last = max(list(actions) + list(probes))
    while bench.cycle <= last:
        for action in actions.get(bench.cycle, ()):
            action()
        cycle = bench.cycle
        await bench.step()
        for probe in probes.get(cycle, ()):
            probe()


@cocotb.test()
async def test_allocation_around_read(dut):
    """Reuse of a tag two cycles and one cycle before the cycle the sweep
    reads its word, in it, and one and two cycles after. The new request is
    never judged by the old entry, and a walk in its pass sees every
    allocation made up to the read."""
    bench = Bench(dut, seed=31)
    epoch = 105
    await bench.start(timebase_div=1, epoch_ticks=(epoch,) * 4)
    keeper = 0
    bench.accept = lambda lane, tag, kind: tag != keeper
    bench.allocate(keeper, 0, 0, 1, 0)
    await bench.step()

    # Old entries, far overdue by the time their tags return. The walk's tags
    # sit five words apart so that no two allocations fall in one cycle.
    offsets = (-2, -1, 0, 1, 2)
    timer_tags = [8 * (10 + index) + (index % 8) for index in range(20)]
    walk_tags = [8 * (8 + 5 * index) + (index + 1) % 8 for index in range(10)]
    tags = timer_tags + walk_tags
    for tag in tags:
        bench.allocate(tag, tag & 1, 1, 50, 0)
        await bench.step()
    for tag in tags:
        bench.claim(tag)
    await bench.step()
    await bench.run(35 * epoch)

    # Timeout reuse, one tag per offset and pass
    reuse = {}
    for index, tag in enumerate(timer_tags):
        offset = offsets[index % len(offsets)]
        read = next_read_cycle(bench, tag // 8)
        await run_schedule(bench, {read + offset: [
            lambda tag=tag: bench.allocate(tag, tag & 1, 2, 60, 0)]})
        reuse[tag] = (read + offset, offset)

    # Walk reuse: tags of dest 61 allocated around their read while an abort
    # walk of 61 is in its pass
    bench.request_walk(61, WALK_ABORT)
    await bench.step()
    await bench.wait_for(lambda: int(dut.u_dut.walk_phase.value) & 3 == 2 and sweep_word_now(bench) <= 4,
                         "walk pass at its start")
    walk_reuse = {}
    actions = {}
    for index, tag in enumerate(walk_tags):
        offset = offsets[index % len(offsets)]
        read = next_read_cycle(bench, tag // 8, lead=3)
        assert read - bench.cycle < WORDS - 8, "walk pass would end first"
        actions.setdefault(read + offset, []).append(
            lambda tag=tag: bench.allocate(tag, tag & 1, 0, 61, 0))
        walk_reuse[tag] = (read + offset, offset)
    await run_schedule(bench, actions)
    await bench.wait_for(lambda: bench.dones, "walk done")
    await bench.run(34 * epoch + 300)

    for tag, (cycle, offset) in reuse.items():
        entry = bench.entries[tag]
        assert entry.cycle == cycle
        events = [event for event in bench.events if event["tag"] == tag and event["cycle"] > cycle]
        assert len(events) == 1, f"tag {tag} reused at offset {offset}: {events}"
        assert events[0]["accepted"] and events[0]["kind"] == ABORT_TIMEOUT
        check_timeout_event(bench, events[0], entry)
    done_cycle = bench.dones[0]["cycle"]
    for tag, (cycle, offset) in walk_reuse.items():
        events = [event for event in bench.events
                  if event["tag"] == tag and event["cycle"] > cycle and event["accepted"]]
        assert len(events) == 1, f"tag {tag} reused at offset {offset}: {events}"
        if offset <= 0:
            assert events[0]["kind"] == ABORT_DEST and events[0]["cycle"] < done_cycle, \
                f"walk missed tag {tag} allocated at offset {offset} from its read"
        elif events[0]["kind"] == ABORT_TIMEOUT:
            check_timeout_event(bench, events[0], bench.entries[tag])


@cocotb.test()
async def test_mark_reuse_window(dut):
    """A due tag whose request ends one cycle before, in, or one or two cycles
    after the cycle its word is judged, and whose tag is reallocated the next
    cycle. The old mark never reaches the new request."""
    bench = Bench(dut, seed=33)
    epoch = 105
    await bench.start(timebase_div=1, epoch_ticks=(epoch,) * 4)
    refused = {0}
    bench.accept = lambda lane, tag, kind: tag not in refused
    bench.allocate(0, 0, 0, 1, 0)
    await bench.step()

    # Due tags on words 20, 30, 40 and 50, refused so they are marked again
    # on every pass
    cases = {-1: 8 * 20 + 3, 0: 8 * 30 + 7, 1: 8 * 40 + 0, 2: 8 * 50 + 5}
    for tag in cases.values():
        bench.allocate(tag, tag & 1, 1, 70, 0)
        refused.add(tag)
        await bench.step()
    await bench.run(34 * epoch)

    seen = {}
    reuse = {}
    for offset, tag in cases.items():
        word = tag // 8
        slot = tag % 8
        judge = next_read_cycle(bench, word) + 1

        def stage_bit(word=word, slot=slot):
            return (int(bench.dut.u_dut.mark_valid_q.value)
                    and int(bench.dut.u_dut.mark_word_q.value) == word
                    and (int(bench.dut.u_dut.mark_due_q.value) >> slot) & 1)

        def claim(tag=tag):
            bench.claim(tag)
            refused.discard(tag)

        probes = {
            judge + 1: [lambda tag=tag, bit=stage_bit: seen.__setitem__((tag, "stage"), bit())],
            judge + 2: [lambda tag=tag: seen.__setitem__(
                (tag, "map"), (int(bench.dut.u_dut.expired_q.value) >> tag) & 1)],
        }
        await run_schedule(bench, {
            judge + offset: [claim],
            judge + offset + 1: [lambda tag=tag: bench.allocate(tag, 1, 3, 71, 1)],
        }, probes)
        reuse[tag] = (judge + offset, judge + offset + 1)
    await bench.run(34 * epoch + 300)

    # The cases must have hit the window they name
    assert not seen[(cases[-1], "stage")], "judge mask let the old mark into the stage"
    assert seen[(cases[0], "stage")], "no old mark in the stage at offset 0"
    assert seen[(cases[1], "stage")], "no old mark in the stage at offset 1"
    assert seen[(cases[2], "map")], "no old mark in the map at offset 2"

    for offset, tag in cases.items():
        claimed, allocated = reuse[tag]
        events = [event for event in bench.events if event["tag"] == tag and event["cycle"] > claimed]
        assert len(events) == 1, f"offset {offset}, tag {tag}: {events}"
        assert events[0]["accepted"] and events[0]["write"] == 1 and events[0]["lane"] == 1
        assert bench.entries[tag].cycle == allocated
        check_timeout_event(bench, events[0], bench.entries[tag])


async def run_walks(dut, bench, requests, extra_cycles=600):
    expected = {}
    for dest, kind in requests:
        wanted = LIVE if kind == WALK_ABORT else QUARANTINED
        expected[(dest, kind)] = {tag for tag, entry in bench.entries.items()
                                  if entry.dest == dest and bench.state[tag] == wanted}
        bench.request_walk(dest, kind)
        await bench.step()
    deadline = bench.cycle + extra_cycles + 3 * WORDS * (len(requests) // 4 + 1)
    while len(bench.dones) < len(requests) and bench.cycle < deadline:
        await bench.step()
    await bench.run(20)
    return expected


def check_walks(bench, expected, timeouts_allowed=False):
    done_order = [(done["dest"], done["kind"]) for done in bench.dones]
    assert sorted(done_order) == sorted(expected.keys()), f"walk done {done_order}"
    for (dest, kind), tags in expected.items():
        done_cycle = next(done["cycle"] for done in bench.dones
                          if (done["dest"], done["kind"]) == (dest, kind))
        event_kind = ABORT_DEST if kind == WALK_ABORT else RELEASE_DRAIN
        hits = [event for event in bench.events
                if event["kind"] == event_kind and event["dest"] == dest]
        hit_tags = {event["tag"] for event in hits}
        assert len(hits) == len(hit_tags)
        assert hit_tags <= tags, f"walk {dest} kind {kind} hit {hit_tags - tags}"
        for tag in tags - hit_tags:
            timed_out = [event for event in bench.events
                         if event["tag"] == tag and event["kind"] == ABORT_TIMEOUT
                         and event["accepted"] and event["cycle"] < done_cycle]
            assert timeouts_allowed and timed_out, f"walk {dest} kind {kind} missed tag {tag}"
        for event in hits:
            assert event["cycle"] < done_cycle
            assert event["dest"] == bench.entries[event["tag"]].dest


@cocotb.test()
async def test_walks(dut):
    """Abort and release walks, four at a time with more queued."""
    bench = Bench(dut, seed=3)
    await bench.start(timebase_div=4, epoch_ticks=(4000, 4000, 4000, 4000))
    rng = bench.rng
    dests = [5, 6, 7, 300, 301, 1023, 0, 512]
    for tag in range(400):
        bench.allocate(tag, rng.randint(0, 1), rng.randint(0, 3), rng.choice(dests + [44, 45]),
                       rng.randrange(4))
        await bench.step()
    for tag in range(0, 400, 3):
        bench.quarantine(tag)
    await bench.step()

    requests = [(5, WALK_ABORT), (6, WALK_ABORT), (7, WALK_RELEASE), (300, WALK_ABORT),
                (301, WALK_RELEASE), (1023, WALK_ABORT), (0, WALK_RELEASE), (44, WALK_RELEASE)]
    expected = await run_walks(dut, bench, requests)
    check_walks(bench, expected)
    for event in bench.events:
        assert event["dest"] in {dest for dest, _ in requests}

    # A walk of a destination with nothing to do still completes
    bench.dones.clear()
    expected = await run_walks(dut, bench, [(900, WALK_ABORT), (900, WALK_RELEASE)])
    check_walks(bench, expected)


@cocotb.test()
async def test_budget_smallest_t(dut):
    """At E = 105 cycles, 512 tags with a walk in the same pass finish by 1.25T."""
    bench = Bench(dut, seed=21)
    epoch = 105
    await bench.start(timebase_div=1, epoch_ticks=(epoch, epoch, epoch, epoch))
    rng = bench.rng
    failed_dest = 40
    for tag in range(NUM_TAGS):
        dest = failed_dest if tag % 4 == 0 else rng.randrange(41, 1024)
        bench.allocate(tag, rng.randint(0, 1), rng.randint(0, 3), dest, 0)
        await bench.step()
    while bench.cycle < 32 * epoch + 20:
        await bench.step()
    expected = await run_walks(dut, bench, [(failed_dest, WALK_ABORT)], extra_cycles=1500)
    await bench.run(8 * epoch)
    check_walks(bench, expected, timeouts_allowed=True)

    limit = 40 * epoch
    seen = set()
    for event in bench.events:
        entry = bench.entries[event["tag"]]
        assert event["tag"] not in seen
        seen.add(event["tag"])
        age = event["cycle"] - entry.cycle
        assert age <= limit, f"tag {event['tag']} completed {age} cycles after issue"
        if event["kind"] == ABORT_TIMEOUT:
            check_timeout_event(bench, event, entry)
    assert seen == set(range(NUM_TAGS))
    dut._log.info("latest abort %d cycles after issue, limit %d",
                  max(event["cycle"] - bench.entries[event["tag"]].cycle
                      for event in bench.events), limit)


@cocotb.test()
async def test_budget_due_together(dut):
    """512 reads due in one epoch, plus a walk, all inside 1.25T."""
    bench = Bench(dut, seed=23)
    epoch = 600
    await bench.start(timebase_div=2, epoch_ticks=(epoch // 2,) * 4)
    failed_dest = 8
    for tag in range(NUM_TAGS):
        bench.allocate(tag, 0, 3, failed_dest if tag % 8 == 3 else 9, 2)
        await bench.step()
    while bench.cycle < 33 * epoch - 100:
        await bench.step()
    expected = await run_walks(dut, bench, [(failed_dest, WALK_ABORT)], extra_cycles=1500)
    await bench.run(2 * epoch)
    check_walks(bench, expected, timeouts_allowed=True)
    limit = 40 * epoch
    assert {event["tag"] for event in bench.events} == set(range(NUM_TAGS))
    for event in bench.events:
        entry = bench.entries[event["tag"]]
        assert event["cycle"] - entry.cycle <= limit
        if event["kind"] == ABORT_TIMEOUT:
            check_timeout_event(bench, event, entry)


@cocotb.test()
async def test_sweep_idle(dut):
    """The timer RAM is not enabled while no tag is live and no walk is queued."""
    bench = Bench(dut, seed=9)
    await bench.start(timebase_div=1, epoch_ticks=(105, 105, 105, 105))
    ticks = 0
    for _ in range(300):
        await bench.step()
        assert int(dut.timer_ram_rd_en.value) == 0
        ticks += int(dut.tick.value)
    assert ticks >= 299

    bench.allocate(12, 0, 0, 1, 0)
    await bench.step()
    active = 0
    for _ in range(100):
        await bench.step()
        active += int(dut.timer_ram_rd_en.value)
    assert active >= 99
    bench.claim(12)
    await bench.run(3)
    for _ in range(2000):
        await bench.step()
        assert int(dut.timer_ram_rd_en.value) == 0
        assert int(dut.rd_valid.value) == 0 and int(dut.wr_valid.value) == 0

    # A walk alone runs one pass and stops again
    bench.request_walk(3, WALK_ABORT)
    await bench.step()
    active = 0
    for _ in range(400):
        await bench.step()
        active += int(dut.timer_ram_rd_en.value)
    assert WORDS <= active <= 2 * WORDS + 8
    assert [(done["dest"], done["kind"]) for done in bench.dones] == [(3, WALK_ABORT)]
    for _ in range(200):
        await bench.step()
        assert int(dut.timer_ram_rd_en.value) == 0


@cocotb.test()
async def test_reset_mid_traffic(dut):
    """A reset in mid-traffic clears marks, walks and counters, and the next
    allocation in the first cycle after reset times out normally."""
    bench = Bench(dut, seed=13)
    await bench.start(timebase_div=1, epoch_ticks=(105, 105, 105, 105))
    for tag in range(64):
        bench.allocate(tag, tag & 1, 0, 2, 0)
        await bench.step()
    await bench.wait_for(lambda: len(bench.events) >= 10, "ten timeout events")
    bench.request_walk(2, WALK_ABORT)
    await bench.step()

    # Reset with marks and a walk pending; the table resets too
    bench.rst_n = 0
    await bench.run(3)
    bench.reset_table()
    bench.rst_n = 1
    bench.allocate(100, 1, 2, 5, 0)
    await bench.step()
    await bench.run(34 * 105 + 200)
    assert bench.dones == []
    assert [event["tag"] for event in bench.events] == [100]
    check_timeout_event(bench, bench.events[0], bench.entries[100])
