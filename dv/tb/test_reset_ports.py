"""Resets of any length against the port rules of the interface specification, section Clock and reset, on either top."""

import os

import cocotb
from cocotb.triggers import FallingEdge, RisingEdge, Timer

from atl_bridge_env import FAR_SOURCES, LOCAL_BASE, BridgeEnv
from atl_defs import RX_DEPTH
from atl_env import SRC_NODE, WINDOW_SHIFT, window_dest
from atl_model import Config
from atl_port_monitor import PortMonitor, level
from atl_remote_node import FULL_STROBE, Behavior

SEED = int(os.environ.get("ATL_SEED", "1"))

SESSION_VALID = 1 << 31


def restart_models(env):
    """The testbench's side of the reset: models, agents and far requesters start again."""
    model = env.model
    model.reset(env.cycle)
    model.reset_counters()
    model.cfg = Config(aperture_base=0, window_shift=WINDOW_SHIFT, src_node=SRC_NODE)
    env.axi.reset_state()
    env.link.reset_state()
    env.far.reset()
    if env.master is not None:
        env.master.reset()
    env.power.reset()


async def after_edge(env, cycle):
    """Returns just after rising edge `cycle`, once the environment has counted it."""
    while True:
        await RisingEdge(env.dut.clk)
        await Timer(100, "ps")
        if env.cycle >= cycle:
            return


async def drive_reset(env, n, length, on_release=None):
    """rst_n low for the edges n to n + length - 1, so edge m is n + length.

    rst_n falls just after edge n - 1 and rises at the falling edge before
    edge m, so stimulus written at a falling edge is never overridden by the
    reset handlers of the AXI drivers.
    """
    dut = env.dut
    await after_edge(env, n - 1)
    dut.rst_n.value = 0
    env.axi.clear_sources()
    await after_edge(env, n)
    env.in_reset = True
    if length > 1:
        await after_edge(env, n + length - 1)
    await FallingEdge(dut.clk)
    restart_models(env)
    if on_release is not None:
        on_release()
    dut.rst_n.value = 1
    env.in_reset = False


async def at_falling(env, cycle):
    while True:
        await FallingEdge(env.dut.clk)
        if env.cycle >= cycle:
            return env.cycle


async def setup(env, session, windows=4):
    """Software's work after every reset: session, address map and, in the bridge, local memory."""
    await env.wait_ready()
    await env.set_session(session)
    for window in range(windows):
        await env.set_map(window, True, window_dest(window))
    if env.bridge:
        await env.write_reg("LOCAL_BASE_LO", LOCAL_BASE & 0xFFFFFFFF)
        await env.write_reg("LOCAL_BASE_HI", LOCAL_BASE >> 32)
        await env.write_reg("LOCAL_EPOCH_TICKS", env.local_epoch_ticks)


async def traffic(env, count, windows=(0, 1, 2, 3), far=True, rate=0.6):
    issued = 0
    while issued < count and not env.errors:
        if env.rng.random() < rate and env.axi.ar.count() < 6 and env.axi.aw.count() < 6:
            env.random_request(list(range(8)), list(windows))
            if far and env.bridge and len(env.far.open) < 48:
                env.far.random_request()
            issued += 1
        await RisingEdge(env.dut.clk)


def block_valid_waiting(env):
    dut = env.dut
    names = [("s_axi_rvalid", "s_axi_rready"), ("s_axi_bvalid", "s_axi_bready")]
    if env.bridge:
        names += [("m_axi_arvalid", "m_axi_arready"), ("m_axi_awvalid", "m_axi_awready"),
                  ("m_axi_wvalid", "m_axi_wready")]
    return any(level(getattr(dut, valid)) == 1 and level(getattr(dut, ready)) == 0 for valid, ready in names)


def check_span(monitor, n, length):
    span = monitor.resets[-1]
    assert (span.n, span.m) == (n, n + length), \
        f"reset measured at edges n {span.n}, m {span.m}; driven for n {n}, m {n + length}"
    assert span.ready_edge == span.m + 2, f"readies not checked after edge m + 2 of the reset at edge {n}"
    return span


async def start_env(dut, seed, **kwargs):
    env = BridgeEnv(dut, seed=seed, memory="hand", **kwargs)
    monitor = PortMonitor(env)
    await env.bring_up(session=5, windows=4)
    return env, monitor


# S1 and S3: a reset alone in mid-traffic

async def mid_traffic_reset(dut, length, seed):
    env, monitor = await start_env(dut, seed, read_latency=(20, 60), write_latency=(20, 60))
    for window in range(4):
        env.remote.behavior[window_dest(window)] = Behavior(latency=(30, 80))
    env.axi.set_ready(0.6, env.rng)
    await traffic(env, 150)

    # Reset while a valid of the block waits for its ready
    for _ in range(2000):
        await FallingEdge(dut.clk)
        if block_valid_waiting(env):
            break
    waiting = block_valid_waiting(env)
    issued = env.master.ar_count + env.master.aw_count if env.bridge else 0
    n = env.cycle + 2
    await drive_reset(env, n, length)
    await setup(env, session=9)
    env.axi.set_ready(1.0, env.rng)
    await traffic(env, 150)
    await env.finish_bridge()
    check_span(monitor, n, length)
    assert waiting, "no valid of the block was waiting when the reset came"
    assert not monitor.errors, f"{len(monitor.errors)} port errors, first: {monitor.errors[0]}"
    if env.bridge:
        assert env.master.ar_count + env.master.aw_count > issued, "no request reached local memory after the reset"


@cocotb.test()
async def test_reset_one_cycle_mid_traffic(dut):
    """A one-cycle rst_n pulse with responses, inbound requests and local memory answers in flight."""
    await mid_traffic_reset(dut, 1, SEED + 400)


@cocotb.test()
async def test_reset_two_cycles_mid_traffic(dut):
    """A two-cycle rst_n pulse in mid-traffic."""
    await mid_traffic_reset(dut, 2, SEED + 401)


@cocotb.test()
async def test_reset_long_mid_traffic(dut):
    """A 50-cycle reset in mid-traffic, with the port rules held through the whole of it."""
    await mid_traffic_reset(dut, 50, SEED + 402)


# S2: accesses in the three cycles around the fall of rst_n

async def apb_write_at(env, setup_cycle, addr, data, log=None, drop_at=None):
    """Hand-driven APB write whose setup phase is sampled at edge setup_cycle + 1.

    With drop_at, the master lets go of the access from edge drop_at on, as an
    APB master that is reset with the block does.
    """
    dut = env.dut
    await at_falling(env, setup_cycle)
    dut.apb_psel.value = 1
    dut.apb_penable.value = 0
    dut.apb_pwrite.value = 1
    dut.apb_paddr.value = addr
    dut.apb_pwdata.value = data
    dut.apb_pstrb.value = 0xF
    dut.apb_pprot.value = 0
    await FallingEdge(dut.clk)
    dut.apb_penable.value = 1
    dropped = False
    for _ in range(400):
        await FallingEdge(dut.clk)
        if drop_at is not None and env.cycle >= drop_at:
            dropped = True
            break
        if level(dut.apb_pready) == 1:
            if log is not None:
                log["apb"] = (env.cycle + 1, level(dut.apb_pslverr))
            break
    if not dropped:
        await FallingEdge(dut.clk)
    dut.apb_psel.value = 0
    dut.apb_penable.value = 0

    # The APB host drives PWRITE only for its writes, so a read after this one
    # would be taken as a write unless the bus is left as the host leaves it
    dut.apb_pwrite.value = 0
    dut.apb_paddr.value = 0
    dut.apb_pwdata.value = 0
    dut.apb_pstrb.value = 0


async def axi_probe_at(env, cycle, read_id, write_id, addr, data, log, hold=True):
    """AR and AW with its single W beat, first sampled at edge cycle + 1 and held until taken.

    Without hold the master is reset with the block and drops what was not taken by edge n.
    """
    dut = env.dut
    await at_falling(env, cycle)
    dut.s_axi_arid.value = read_id
    dut.s_axi_araddr.value = addr
    dut.s_axi_arlen.value = 1
    dut.s_axi_arsize.value = 6
    dut.s_axi_arburst.value = 1
    dut.s_axi_arlock.value = 0
    dut.s_axi_arcache.value = 3
    dut.s_axi_arprot.value = 0
    dut.s_axi_awid.value = write_id
    dut.s_axi_awaddr.value = addr + 0x1000
    dut.s_axi_awlen.value = 0
    dut.s_axi_awsize.value = 6
    dut.s_axi_awburst.value = 1
    dut.s_axi_awlock.value = 0
    dut.s_axi_awcache.value = 3
    dut.s_axi_awprot.value = 0
    dut.s_axi_wdata.value = data
    dut.s_axi_wstrb.value = FULL_STROBE
    dut.s_axi_wlast.value = 1
    for channel in ("ar", "aw", "w"):
        getattr(dut, f"s_axi_{channel}valid").value = 1

    # Readies are flop outputs, so the value at this falling edge decides the next rising edge
    waiting = {"ar", "aw", "w"}
    taken = []
    for _ in range(400):
        for channel in taken:
            getattr(dut, f"s_axi_{channel}valid").value = 0
        if not waiting or (env.in_reset and not hold):
            break
        taken = [channel for channel in sorted(waiting) if level(getattr(dut, f"s_axi_{channel}ready")) == 1]
        for channel in taken:
            log[channel] = env.cycle + 1
            waiting.discard(channel)
        await FallingEdge(dut.clk)
    for channel in ("ar", "aw", "w"):
        getattr(dut, f"s_axi_{channel}valid").value = 0
    dut.s_axi_wlast.value = 0


async def held_response(env, window, read_id):
    """A read whose response the remote node holds back, for sending at a chosen cycle."""
    dest = window_dest(window)
    env.remote.behavior[dest] = Behavior(silent=True)
    env.axi.read(read_id, (window << WINDOW_SHIFT) + 0x2000, 0)
    for _ in range(500):
        if env.remote.held.get(dest):
            break
        await RisingEdge(env.dut.clk)
    responses = env.remote.held.pop(dest, [])
    env.remote.behavior[dest] = Behavior(latency=(30, 60))
    assert len(responses) == 1, f"{len(responses)} held responses for window {window}"
    return responses[0]


async def around_the_fall(env, monitor, offset, value):
    """One reset of three cycles with an APB write, an AXI read and write, an inbound request and a response
    placed so that they complete at edge n + offset, or, for offset 1, are presented for edge n + 1."""
    dut = env.dut
    await env.wait_quiet()
    response = await held_response(env, 3, 0x60)
    start = await at_falling(env, env.cycle + 1)
    n = start + 8
    length = 3
    m = n + length
    edge = n + offset
    log = {}

    # APB completes at edge setup + 3, so offset 1 is the write whose PREADY would rise after edge n
    cocotb.start_soon(apb_write_at(env, edge - 3, env.regs["SESSION"], value, log))
    probe_cycle = n if offset == 1 else edge - 1
    axi = cocotb.start_soon(axi_probe_at(env, probe_cycle, 0x50, 0x51, 0x100, env.rng.getrandbits(512), log,
                                             hold=offset == 1))
    reset = cocotb.start_soon(drive_reset(env, n, length))

    # Link messages reach the lanes one cycle after they are queued
    link_cycle = n if offset == 1 else edge - 1
    await at_falling(env, link_cycle - 1)
    inbound = env.far.read(FAR_SOURCES[1], env.far.region(FAR_SOURCES[1]) + 0x40, 1)
    inbound_message = env.link.rx_header_queue[-1]
    env.remote.inject(response, link_cycle)
    await reset
    await axi
    await env.wait_ready()
    await env.cycles(120)

    # What the ports showed
    expected = m + 3 if offset == 1 else edge
    problems = []
    for channel in ("ar", "aw"):
        if log.get(channel) != expected:
            problems.append(f"{channel.upper()} taken at edge {log.get(channel)}, expected {expected}")
    # The W beat goes with an AW that waited in the cycle before, as the held
    # one did, and otherwise an edge after it, which at edge n + 1 is too late
    if offset == 1:
        wanted = expected
    else:
        wanted = expected + 1 if expected + 1 <= n else None
    if log.get("w") != wanted:
        problems.append(f"W taken at edge {log.get('w')}, expected {wanted}")
    if log.get("apb") != (expected, 0):
        problems.append(f"APB write completed at {log.get('apb')}, expected edge {expected} with PSLVERR 0")
    if inbound_message.sop_cycle != link_cycle:
        problems.append(f"inbound request driven in cycle {inbound_message.sop_cycle}, planned {link_cycle}")
    if response.sop_cycle != link_cycle:
        problems.append(f"response driven in cycle {response.sop_cycle}, planned {link_cycle}")
    if env.link.rx_credits != [RX_DEPTH[0], RX_DEPTH[1]]:
        problems.append(f"RX credits after tl_ready {env.link.rx_credits}, expected {RX_DEPTH[0]} and {RX_DEPTH[1]}")

    # The write before the reset is undone, the held one performed afterwards
    session = await env.read_reg("SESSION")
    expected_session = (value | SESSION_VALID) if offset == 1 else 0
    if session != expected_session:
        problems.append(f"SESSION reads {session:#x}, expected {expected_session:#x}")
    dropped = await env.read_reg("CNT_INBOUND_DROPPED")
    if dropped != 0:
        problems.append(f"CNT_INBOUND_DROPPED reads {dropped} after the reset, expected 0")
    if offset == 1:
        env.model.write_session(value)
        env.session = value
    for problem in problems:
        env.fail(f"offset {offset:+d}: {problem}")

    # The held AXI requests complete with DECODE, as the map is empty after reset
    await env.wait_quiet()
    decodes = await env.read_reg("CNT_LOCAL_DECODE")
    if decodes != (2 if offset == 1 else 0):
        env.fail(f"offset {offset:+d}: CNT_LOCAL_DECODE reads {decodes}, expected {2 if offset == 1 else 0}")
    assert inbound.answered_cycle is None, "an inbound request taken before the reset was answered"
    return n, m


@cocotb.test()
async def test_reset_around_the_fall(dut):
    """APB, AXI and link transfers at edge n - 1, at edge n and presented for edge n + 1."""
    env, monitor = await start_env(dut, SEED + 410)
    for window in range(4):
        env.remote.behavior[window_dest(window)] = Behavior(latency=(30, 60))
    await traffic(env, 40)
    for offset, value in ((-1, 0x3), (0, 0xA), (1, 0xC)):
        n, m = await around_the_fall(env, monitor, offset, value)
        check_span(monitor, n, m - n)
        await setup(env, session=(env.session + 7) % 16)
        await traffic(env, 40)
    await env.finish_bridge()
    assert not monitor.errors, f"{len(monitor.errors)} port errors, first: {monitor.errors[0]}"


# S1: accesses in the first cycle after rst_n rises

@cocotb.test()
async def test_reset_first_cycle_after(dut):
    """AR, AW with W, APB and a message on each VC presented as rst_n rises, then a request that waits for the session."""
    env, monitor = await start_env(dut, SEED + 420)
    for window in range(4):
        env.remote.behavior[window_dest(window)] = Behavior(latency=(30, 60))
    await traffic(env, 40)
    await env.wait_quiet()
    if env.bridge:
        await env.wait_far_quiet()
    response = await held_response(env, 2, 0x61)
    await env.wait_quiet()
    n = env.cycle + 3
    length = 5
    m = n + length
    log = {}
    dut = env.dut

    # The APB access: a register that reads back, LOCAL_BASE_HI in the bridge so
    # that the inbound request below reaches local memory at its base
    register, value = ("LOCAL_BASE_HI", LOCAL_BASE >> 32) if env.bridge else ("DRAIN_TIMEOUT", 0x1234)
    inbound = {}

    def present():
        # rst_n rises at this falling edge, so everything here is sampled first at edge m
        inbound["request"] = env.far.read(FAR_SOURCES[2], env.far.region(FAR_SOURCES[2]) + 0x80, 2)
        env.remote.inject(response, env.cycle + 1)

    axi = cocotb.start_soon(axi_probe_at(env, m - 1, 0x52, 0x53, 0x40, env.rng.getrandbits(512), log))
    apb = cocotb.start_soon(apb_write_at(env, m - 1, env.regs[register], value, log))
    await drive_reset(env, n, length, on_release=present)
    await axi
    await apb
    span = check_span(monitor, n, length)

    problems = []
    for channel in ("ar", "aw"):
        if log.get(channel) != m + 3:
            problems.append(f"{channel.upper()} taken at edge {log.get(channel)}, expected {m + 3}")
    # The AW waited through the reset, so its W beat goes with it
    if log.get("w") != m + 3:
        problems.append(f"W taken at edge {log.get('w')}, expected {m + 3}")
    if log.get("apb") != (m + 3, 0):
        problems.append(f"APB write completed at {log.get('apb')}, expected edge {m + 3} with PSLVERR 0")
    seen = await env.read_reg(register)
    if seen != value:
        problems.append(f"{register} reads {seen:#x}, expected {value:#x}")
    for problem in problems:
        env.fail(problem)

    # Both AXI requests complete with DECODE, the inbound request is answered in the bridge
    await env.wait_quiet()
    if env.bridge:
        await env.write_reg("LOCAL_BASE_LO", LOCAL_BASE & 0xFFFFFFFF)
        await env.wait_far_quiet()
        assert inbound["request"].answered_cycle is not None, "inbound request of the first cycle not answered"
    else:
        dropped = await env.read_reg("CNT_INBOUND_DROPPED")
        assert dropped == 1, f"CNT_INBOUND_DROPPED reads {dropped}, expected 1"

    # A link request waits pending until the session is written
    await env.set_map(0, True, window_dest(0))
    sent_before = env.remote.requests_seen
    env.axi.read(0x54, 0x40, 0)
    await env.cycles(300)
    waiting_sent = env.remote.requests_seen - sent_before
    completed = env.axi.completed
    await env.set_session((env.session + 3) % 16)
    await env.wait_quiet()
    for window in range(1, 4):
        await env.set_map(window, True, window_dest(window))
    await traffic(env, 40)
    await env.finish_bridge()
    assert waiting_sent == 0, f"{waiting_sent} link requests sent before the session was written"
    assert env.axi.completed > completed, "the request that waited for the session never completed"
    assert env.model.counters["local_decode"].low >= 2, "the first-cycle AXI requests did not complete with DECODE"
    assert not monitor.errors, f"{len(monitor.errors)} port errors, first: {monitor.errors[0]}"
    assert span.m == m


# Credits and tl_ready across a reset

@cocotb.test()
async def test_reset_credits(dut):
    """Credits in flight both ways at the reset, full receive depth afterwards and full-rate responses."""
    env, monitor = await start_env(dut, SEED + 430)
    for window in range(4):
        env.remote.behavior[window_dest(window)] = Behavior(latency=(20, 40))
    env.link.starve = [True, False]
    env.link.rx_pause = 0.0
    await traffic(env, 120)
    await env.cycles(30)
    before = (list(env.link.rx_credits), list(env.link.tx_credits))

    returns = []
    cleared = []
    taken = [0, 0]

    # Beats that the link sends after the reset (responses still due from before it)
    # free their queue entries again, and each comes back as one more credit
    def count_taken(message, cycle):
        taken[message.vc] += max(1, len(message.beats))

    # The watcher starts at the release, so the cycles with tl_ready low that it
    # sees are those between the release and the rise of tl_ready
    async def watch_credits():
        while True:
            await FallingEdge(dut.clk)
            if level(dut.tl_ready) == 1:
                returns.append((env.cycle, level(dut.tl_rx_credit_vc0), level(dut.tl_rx_credit_vc1)))
            else:
                cleared.append(env.link.rx_credits == [0, 0] and env.link.tx_credits == [0, 0]
                               and not env.link.credit_pipe)

    n = env.cycle + 3
    await drive_reset(env, n, 4)
    env.link.starve = [False, False]
    watcher = cocotb.start_soon(watch_credits())
    env.link.rx_listeners.append(count_taken)
    await env.wait_ready()
    await env.cycles(60)
    watcher.cancel()
    env.link.rx_listeners.remove(count_taken)
    check_span(monitor, n, 4)

    # Two credits per cycle per VC from the rise of tl_ready, exactly the receive depth
    first = returns[0][0] if returns else None
    vc0 = [credit for _, credit, _ in returns]
    vc1 = [credit for _, _, credit in returns]
    lead = [next((index for index, credit in enumerate(vc) if credit), None) for vc in (vc0, vc1)]
    await setup(env, session=11)

    # Full rate afterwards: 64 B reads with a short fixed round trip
    count = 1200
    span_cycles = await env.full_rate_reads(count)
    await env.finish_bridge()
    env.log.info("credits before the reset %s, after it VC 0 %s, VC 1 %s, beats taken %s; "
                 "%d reads in %d cycles", before, vc0[:40], vc1[:40], taken, count, span_cycles)
    assert before[0] != [RX_DEPTH[0], RX_DEPTH[1]] or before[1] != [0, 0], "no credit was in flight at the reset"
    assert cleared and all(cleared), "the link model kept credit state while tl_ready was low"
    assert first == monitor.resets[-1].m + 2, f"tl_ready seen in cycle {first}, expected {monitor.resets[-1].m + 2}"
    for vc, credits in ((0, vc0), (1, vc1)):
        cycles = RX_DEPTH[vc] // 2
        start_index = lead[vc]
        assert start_index is not None and start_index <= 2, \
            f"VC {vc} credits start {start_index} cycles after tl_ready rose, expected at most 2"
        assert credits[start_index:start_index + cycles] == [2] * cycles, \
            f"VC {vc} credits after tl_ready {credits[:cycles + 4]}, expected {cycles} cycles of 2"
        assert sum(credits) == RX_DEPTH[vc] + taken[vc], \
            f"VC {vc} returned {sum(credits)} credits, expected {RX_DEPTH[vc]} and {taken[vc]} for beats taken"
    assert count / span_cycles >= 0.9, f"{count} reads took {span_cycles} cycles after the reset"
    assert not monitor.errors, f"{len(monitor.errors)} port errors, first: {monitor.errors[0]}"
    env.check_errors()


# Low power across a reset

@cocotb.test()
async def test_reset_in_low_power(dut):
    """Reset with lp_req and lp_ack high; nothing is sent while lp_ack stays high, then the order holds."""
    env, monitor = await start_env(dut, SEED + 440)
    for window in range(4):
        env.remote.behavior[window_dest(window)] = Behavior(latency=(20, 40))
    await env.write_reg("IDLE_CYCLES", 16)
    await traffic(env, 30)
    await env.wait_quiet()
    if env.bridge:
        await env.wait_far_quiet()
    for _ in range(2000):
        if level(dut.lp_req) == 1 and level(dut.lp_ack) == 1:
            break
        await RisingEdge(dut.clk)
    in_low_power = level(dut.lp_req) == 1 and level(dut.lp_ack) == 1

    # The link layer keeps lp_ack high until we let it go
    hold = {"ack": True}
    sample = env.link.sample

    def sample_holding(cycle):
        sample(cycle)
        if hold["ack"]:
            env.link.lp_ack = 1

    env.link.sample = sample_holding
    sent = []

    async def watch_tx():
        while True:
            await FallingEdge(dut.clk)
            if level(dut.lp_ack) == 1 and (level(dut.tl_tx_d_valid) or level(dut.tl_tx_h_valid)):
                sent.append(env.cycle)
            # Only while the link layer holds lp_ack, because a normal entry later has both high too
            if hold["ack"] and level(dut.lp_ack) == 1 and level(dut.lp_req) == 1 and not env.in_reset \
                    and env.cycle > released:
                raised.append(env.cycle)

    released = 1 << 60
    raised = []
    cocotb.start_soon(watch_tx())
    n = env.cycle + 3
    await drive_reset(env, n, 3)
    released = env.cycle
    await setup(env, session=(env.session + 5) % 16)

    # Requests wait while lp_ack is high. The block allocates nothing until
    # lp_ack has fallen, so some of them may still wait at AXI.
    completed = env.axi.completed
    for index in range(8):
        env.axi.read(index, ((index % 4) << 30) + 0x40 * index, 0)
    if env.bridge:
        env.far.read(FAR_SOURCES[0], env.far.region(FAR_SOURCES[0]), 1)
    await env.cycles(400)
    finished = env.axi.completed - completed
    hold["ack"] = False
    await traffic(env, 40)
    await env.finish_bridge()
    check_span(monitor, n, 3)
    assert in_low_power, "lp_req and lp_ack never both high before the reset"
    assert not sent, f"messages sent while lp_ack was high, first in cycle {sent[0]}"
    assert not raised, f"lp_req rose while lp_ack stayed high after the reset, cycle {raised[0]}"
    assert finished == 0, f"{finished} of 8 reads completed while lp_ack was high, expected none"
    assert not monitor.errors, f"{len(monitor.errors)} port errors, first: {monitor.errors[0]}"
