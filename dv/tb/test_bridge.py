"""Top-level tests of the bridge build: completer and requester side together."""

import os

import cocotb
from cocotb.triggers import RisingEdge

from atl_bridge_env import FAR_SOURCES, BridgeEnv
from atl_defs import BEAT_BYTES, MsgType, RspStatus
from atl_env import window_dest
from atl_remote_node import Behavior

SEED = int(os.environ.get("ATL_SEED", "1"))


async def mixed_traffic(env, local_count, far_count, ids=range(16), windows=range(8), rate=0.5, far_rate=0.5,
                        far_lines=256, far_sources=FAR_SOURCES, far_limit=48):
    local_left, far_left = local_count, far_count
    while (local_left or far_left) and not env.errors:
        if local_left and env.rng.random() < rate and env.axi.ar.count() < 6 and env.axi.aw.count() < 6:
            env.random_request(list(ids), list(windows))
            local_left -= 1
        if far_left and env.rng.random() < far_rate and len(env.far.open) < far_limit:
            if env.far.random_request(env.rng.choice(far_sources), lines=far_lines) is not None:
                far_left -= 1
        await RisingEdge(env.dut.clk)


def randomize_latency(env, windows, low=10, high=200):
    for window in windows:
        first = env.rng.randint(low, high)
        env.remote.behavior[window_dest(window)] = Behavior(latency=(first, first + env.rng.randint(0, 40)))


@cocotb.test()
async def test_bridge_end_to_end(dut):
    """Inbound reads and writes from four sources into AxiRam while the requester side runs random traffic."""
    env = BridgeEnv(dut, seed=SEED + 100, memory="ram")
    env.preload_ram(256)
    await env.bring_up()
    randomize_latency(env, range(8))
    env.axi.set_ready(0.8, env.rng)
    await mixed_traffic(env, 600, 800)
    await env.finish_bridge()
    answered = len(env.far.answered)
    env.log.info("inbound answered %d, m_axi AR %d AW %d", answered, env.master.ar_count, env.master.aw_count)
    assert answered == 800, f"{answered} inbound requests answered of 800"


@cocotb.test()
async def test_bridge_write_before_read(dut):
    """Local memory returns B ahead of earlier reads on the same ID, so B must find the write list."""
    env = BridgeEnv(dut, seed=SEED + 101, memory="hand", read_latency=(60, 120), write_latency=(1, 4))
    await env.bring_up()
    source = FAR_SOURCES[1]
    issued = 0
    while issued < 300 and not env.errors:
        if env.rng.random() < 0.6 and len(env.far.open) < 40:
            if env.far.random_request(source, write_share=0.5, lines=512) is not None:
                issued += 1
        await RisingEdge(dut.clk)
    await env.finish_bridge()
    overtakes = env.local.overtakes
    env.log.info("B ahead of an earlier R on its ID: %d times", overtakes)
    assert overtakes > 20, f"local memory sent B ahead of an earlier R only {overtakes} times"


@cocotb.test()
async def test_bridge_local_errors(dut):
    """SLVERR and DECERR from local memory come back as status 1 and 2, with one beat for a read."""
    env = BridgeEnv(dut, seed=SEED + 102, memory="hand", local_ready=0.7)
    await env.bring_up()
    plan = env.far.plan
    for source in FAR_SOURCES:
        base = env.far.region(source)
        for line in range(0, 256, 3):
            plan[base + line * BEAT_BYTES] = ("slverr",) if line % 2 else ("decerr",)
    randomize_latency(env, range(4))
    await mixed_traffic(env, 200, 500, windows=range(4))
    await env.finish_bridge()
    statuses = [request.status for request in env.far.answered]
    for status in (RspStatus.OKAY, RspStatus.SLVERR, RspStatus.DECERR):
        assert statuses.count(status) > 10, f"only {statuses.count(status)} answers with status {status}"


def last_beat(request):
    """Cycle of the last RX beat of an inbound request, which arrives in consecutive beats."""
    return request.arrival_cycle + (request.beats - 1 if request.mtype == MsgType.WR_REQ else 0)


async def local_timeout(dut, seed, local_epoch):
    env = BridgeEnv(dut, seed=seed, memory="hand", read_latency=(5, 20), write_latency=(5, 20))
    await env.bring_up(local_epoch=local_epoch)
    period = env.local_timeout()
    env.local.late_delay = period + period // 2
    source = FAR_SOURCES[2]
    base = env.far.region(source)
    late = []
    for index in range(8):
        env.far.plan[base + index * BEAT_BYTES] = ("late",)
        if index % 2:
            late.append(env.far.write(source, base + index * BEAT_BYTES, 1))
        else:
            late.append(env.far.read(source, base + index * BEAT_BYTES, 1))
    await mixed_traffic(env, 100, 200, far_sources=FAR_SOURCES[:2] + FAR_SOURCES[3:])
    await env.wait_far_quiet(limit=4 * period)

    # Wait for the late local answers, which the completer must take and drop
    for _ in range(2 * period):
        if env.local.idle() or env.errors:
            break
        await RisingEdge(dut.clk)
    await env.cycles(50)
    for request in late:
        if request.answered_cycle is None:
            continue
        # From the last beat of the request to the answer at the TX port,
        # 32E to 33E + 263 cycles (interface specification, section Completer)
        waited = request.answered_cycle - last_beat(request)
        latest = period + period // 32 + 263
        if not period <= waited <= latest:
            env.fail(f"local timeout of source {source:#x} tag {request.tag} answered {waited} cycles after "
                     f"arrival, expected {period} to {latest}")
        env.log.info("local timeout of tag %d answered %d cycles after arrival, window %d to %d",
                     request.tag, waited, period, latest)
    assert env.local.idle(), "local memory still holds late answers"
    await env.finish_bridge(local_counters={"CNT_CPL_LOCAL_TIMEOUT": len(late), "CNT_CPL_LATE_DROPPED": len(late)})


@cocotb.test()
async def test_bridge_local_timeout(dut):
    """Local memory answers after the local timeout; status 3 goes out in time and the late answers are dropped."""
    await local_timeout(dut, SEED + 103, 105)


@cocotb.test()
async def test_bridge_local_timeout_short(dut):
    """The same at the shortest local epoch the specification allows (16 cycles, a local timeout of 512 cycles)."""
    await local_timeout(dut, SEED + 106, 16)


@cocotb.test()
async def test_bridge_drain_marker(dut):
    """A drain marker is answered only after every earlier request of its source, and not held by others."""
    env = BridgeEnv(dut, seed=SEED + 104, memory="hand", read_latency=(150, 300), write_latency=(150, 300))
    await env.bring_up()
    markers = []
    for round_index in range(6):
        for _ in range(30):
            env.far.random_request(env.rng.choice(FAR_SOURCES), lines=256)
            await RisingEdge(dut.clk)
        for number, source in enumerate(FAR_SOURCES):
            markers.append(env.far.marker(source, (round_index + number) % 4))
        # A marker with nothing open before it on a quiet source
        await env.cycles(env.rng.randint(0, 40))
    await env.finish_bridge()
    early = [marker for marker in markers if marker.before]
    env.log.info("%d markers, %d with earlier requests open", len(markers), len(early))
    assert len(early) > len(markers) // 2, "too few markers found earlier requests open"


@cocotb.test()
async def test_bridge_inbound_full(dut):
    """More inbound requests than completer slots: VC 0 credit is held back and requests still complete."""
    env = BridgeEnv(dut, seed=SEED + 105, memory="hand", read_latency=(300, 400), write_latency=(300, 400),
                    local_ready=0.5)
    await env.bring_up()
    randomize_latency(env, range(4), 50, 100)
    await mixed_traffic(env, 300, 700, windows=range(4), far_rate=1.0, far_limit=400, far_lines=1024)
    await env.finish_bridge()
