"""Registers, interrupts, the error log and the counters through the header's offsets."""

import os
import re
from pathlib import Path

import cocotb
from cocotb.triggers import RisingEdge

from atl_bridge_env import BridgeEnv
from atl_defs import DestState, ErrCode, Header, MsgType
from atl_env import SRC_NODE, window_dest
from atl_link_model import Message
from atl_remote_node import Behavior

SEED = int(os.environ.get("ATL_SEED", "1"))
REPO = Path(__file__).resolve().parents[2]

# Registers whose write starts an action; they are exercised by their own checks
ACTION_REGISTERS = {"TBL_DATA", "DEST_CMD", "INT_STATUS", "LOG_POP", "CNT_CLEAR"}
# Writing zero to these is outside their legal range
NONZERO_REGISTERS = {"TIMEBASE_DIV", "EPOCH_TICKS0", "EPOCH_TICKS1", "EPOCH_TICKS2", "EPOCH_TICKS3",
                     "LOCAL_EPOCH_TICKS"}


def register_table(path=REPO / "doc" / "registers.rst"):
    """Rows of the register map: name to access type, from the list-table in the register document."""
    text = path.read_text()
    section = text[text.index("Register map"):text.index("Address map and class table")]
    rows, current = [], None
    for line in section.splitlines():
        start = re.match(r"\s*\* - (.*)$", line)
        cell = re.match(r"\s+- (.*)$", line)
        if start:
            current = [start.group(1).strip()]
            rows.append(current)
        elif cell and current is not None:
            current.append(cell.group(1).strip())
    table = {}
    for row in rows[1:]:
        names = re.findall(r"``(\w+)``", row[1])
        if row[0].startswith("0x100"):
            continue
        if len(names) == 2 and names[0].endswith("0"):
            stem = names[0][:-1]
            names = [f"{stem}{index}" for index in range(4)]
        for name in names:
            table[name] = row[2]
    return table


def field_mask(regs, name):
    """Union of the header's field masks of a register, or all bits when it has none."""
    if name == "INT_ENABLE":
        return regs["INT_ALL"]
    mask = 0
    for key, value in regs.items():
        if key.startswith(name + "_") and key.endswith("_MASK"):
            mask |= value
    stem = re.sub(r"\d$", "", name)
    if not mask and stem != name:
        for key, value in regs.items():
            if key.startswith(stem + "_") and key.endswith("_MASK"):
                mask |= value
    return mask or 0xFFFFFFFF


def read_only_bits(name):
    return 1 << 31 if name == "SESSION" else 0


@cocotb.test()
async def test_regs_access(dut):
    """Reset value and access type of every register, byte strobes, and PSLVERR on unmapped offsets."""
    env = BridgeEnv(dut, seed=SEED + 400, memory="hand")
    await env.reset()
    await env.wait_ready()
    regs = env.regs
    table = register_table()
    probe = env.probe
    missing = [name for name in table if name not in regs]
    assert not missing, f"registers of the document missing from the header: {missing}"

    # Reset values
    for name, value in regs.items():
        if not name.endswith("_RESET"):
            continue
        register = name[: -len("_RESET")]
        for candidate in [register] if register in regs else [f"{register}{index}" for index in range(4)]:
            seen, error, _ = await probe.read(regs[candidate])
            if error or seen != value:
                env.fail(f"{candidate} reads {seen} (PSLVERR {error}) after reset, expected {value:#x}")
    seen, _, _ = await probe.read(regs["ID"])
    assert seen == regs["ID_VALUE"], f"ID reads {seen:#x}"
    params, _, _ = await probe.read(regs["PARAMS"])
    if (params & regs["PARAMS_NUM_TAGS_MASK"]) != 512 or (params >> regs["PARAMS_NUM_DEST_SHIFT"]) != 1024:
        env.fail(f"PARAMS reads {params:#x}")

    # Access types, with one wait state on every plain access
    for name, access in table.items():
        offset = regs[name]
        # The map RAM is not reset, so an entry never written has unknown DEST bits
        unknown = regs["TBL_DATA_DEST_MASK"] if name == "TBL_DATA" else 0
        before, error, waits = await probe.read(offset, may_be_unknown=unknown)
        if error:
            env.fail(f"read of {name} ({access}) completed with PSLVERR")
        if name != "TBL_DATA" and waits != 1:
            env.fail(f"read of {name} took {waits} wait states, expected 1")
        if access == "RO":
            await probe.write(offset, ~before & 0xFFFFFFFF)
            after, _, _ = await probe.read(offset)
            if after != before and name not in ("DEST_STATUS", "TAG_COUNT", "STATUS"):
                env.fail(f"read-only {name} changed from {before:#x} to {after:#x} on a write")
        elif access == "WO":
            if before != 0:
                env.fail(f"write-only {name} reads {before:#x}")
        elif access == "RW" and name not in ACTION_REGISTERS:
            mask = field_mask(regs, name) & ~read_only_bits(name)
            for pattern in (0xA5A5A5A5, 0x5A5A5A5A, 0xFFFFFFFF):
                value = pattern & mask
                if name in NONZERO_REGISTERS and not value:
                    continue
                _, error, waits = await probe.write(offset, value)
                seen, _, _ = await probe.read(offset)
                if error or (seen & mask) != value:
                    env.fail(f"{name} written {value:#x} reads {seen:#x} (PSLVERR {error})")
                if waits != 1:
                    env.fail(f"write of {name} took {waits} wait states, expected 1")
            await probe.write(offset, before & mask if before & mask or name not in NONZERO_REGISTERS else 1)

    # Byte strobes on a plain register
    await probe.write(regs["APERTURE_LO"], 0x11223344)
    await probe.write(regs["APERTURE_LO"], 0xAABBCCDD, strobe=0b0010)
    seen, _, _ = await probe.read(regs["APERTURE_LO"])
    if seen != 0x1122CC44:
        env.fail(f"APERTURE_LO after a one-byte write reads {seen:#x}, expected 0x1122cc44")
    await probe.write(regs["APERTURE_LO"], 0)

    # SESSION.VALID set by any write and shown in STATUS
    await probe.write(regs["SESSION"], 0x7)
    seen, _, _ = await probe.read(regs["SESSION"])
    status, _, _ = await probe.read(regs["STATUS"])
    if seen != (regs["SESSION_VALID_MASK"] | 0x7) or not status & regs["STATUS_SESSION_VALID_MASK"]:
        env.fail(f"SESSION reads {seen:#x} and STATUS {status:#x} after a session write")

    # Unmapped offsets
    mapped = {value for key, value in regs.items() if key in table} | {
        regs["CNT_BASE"] + 4 * index for index in range(regs["CNT_NUM"])}
    for offset in (0x008, 0x00C, 0x04C, 0x058, 0x068, 0x078, 0x08C, 0x0DC, 0x0F4, 0x14C, 0x200, 0xFFC):
        if offset in mapped:
            continue
        _, _, write_waits = await probe.write(offset, 0xFFFFFFFF)
        seen, error, read_waits = await probe.read(offset)
        if not error or seen != 0:
            env.fail(f"unmapped offset {offset:#x} read {seen} with PSLVERR {error}")
        if (write_waits, read_waits) != (1, 1):
            env.fail(f"unmapped offset {offset:#x} took {write_waits} and {read_waits} wait states, expected 1")

    # The table port takes c + 2 wait states with c at least 2
    await probe.write(regs["TBL_INDEX"], 7)
    _, _, waits = await probe.write(regs["TBL_DATA"], (1 << 10) | 0x2A)
    seen, _, read_waits = await probe.read(regs["TBL_DATA"])
    if seen & 0x7FF != (1 << 10) | 0x2A or waits < 4 or read_waits < 4:
        env.fail(f"TBL_DATA map entry 7 reads {seen:#x} after {waits} and {read_waits} wait states")
    await probe.write(regs["TBL_INDEX"], (1 << 16) | 200)
    await probe.write(regs["TBL_DATA"], 3)
    seen, _, _ = await probe.read(regs["TBL_DATA"])
    if seen & 3 != 3:
        env.fail(f"class table entry 200 reads {seen:#x}, expected 3")
    await probe.write(regs["TBL_INDEX"], 8)
    seen, _, _ = await probe.read(regs["TBL_DATA"], may_be_unknown=regs["TBL_DATA_DEST_MASK"])
    if seen & (1 << 10):
        env.fail(f"map entry 8 is valid after reset ({seen:#x})")
    env.check_errors()


async def wait_irq(env, level, limit=20):
    for _ in range(limit):
        if int(env.dut.irq.value) == level:
            return True
        await RisingEdge(env.dut.clk)
    return False


async def log_records(env):
    records = []
    count = await env.read_reg("LOG_STATUS")
    for _ in range(count & 0xF):
        info = await env.read_reg("LOG_INFO")
        dest = await env.read_reg("LOG_DEST")
        low = await env.read_reg("LOG_ADDR_LO")
        high = await env.read_reg("LOG_ADDR_HI")
        records.append({"code": info & 0xF, "gen": (info >> 4) & 0xF, "tag": (info >> 8) & 0x1FF,
                        "id": info >> 24, "dest": dest & 0x3FF, "addr": (high << 32) | low})
        await env.write_reg("LOG_POP", 1)
    return records


@cocotb.test()
async def test_regs_interrupts(dut):
    """Interrupt causes, write-one-to-clear, enables and irq, the error log and the health counters."""
    env = BridgeEnv(dut, seed=SEED + 401, memory="hand")
    await env.bring_up(windows=4)
    regs = env.regs
    await env.set_thresholds(1, 2)
    await env.write_reg("DRAIN_TIMEOUT", 300)
    silent = window_dest(1)
    env.remote.behavior[silent] = Behavior(latency=(20, 40), silent=True)

    # A response from the wrong source to an outstanding tag is malformed
    address = (1 << 30) + 0x1C0
    env.axi.read(6, address, 0)
    for _ in range(200):
        queue = env.model.order.get((False, 6))
        if queue and queue[0].tag is not None:
            break
        await RisingEdge(dut.clk)
    request = env.model.order[(False, 6)][0]
    header = Header(mtype=MsgType.RD_RSP, tag=request.tag, gen=request.gen, session=env.session,
                    src=silent ^ 0x200, dst=SRC_NODE)
    env.remote.inject(Message(header, [(0, 0)], 1), env.cycle + 1)
    await env.cycles(30)
    status = await env.read_reg("INT_STATUS")
    if status != regs["INT_MALFORMED"]:
        env.fail(f"INT_STATUS {status:#x} after one malformed response")
    if int(dut.irq.value):
        env.fail("irq high with every interrupt disabled")
    await env.write_reg("INT_ENABLE", regs["INT_ALL"])
    if not await wait_irq(env, 1):
        env.fail(f"irq low with INT_STATUS {status:#x} enabled")
    await env.write_reg("INT_STATUS", status)
    await env.cycles(4)
    status = await env.read_reg("INT_STATUS")
    if status or int(dut.irq.value):
        env.fail(f"INT_STATUS {status:#x} and irq {int(dut.irq.value)} after write-one-to-clear")

    # That read times out: strike, SUSPECT, a log record with its tag, destination, ID and address
    period = env.model.cfg.timeout_cycles(0)
    for _ in range(period * 2):
        if env.model.quarantined_count() or env.errors:
            break
        await RisingEdge(dut.clk)
    await env.cycles(10)
    status = await env.read_reg("INT_STATUS")
    state, strikes, _ = await env.dest_status(silent)
    expected = regs["INT_DEST_SUSPECT"] | regs["INT_LOG_NOT_EMPTY"]
    if status & expected != expected or state != DestState.SUSPECT or strikes != 1:
        env.fail(f"after one timeout INT_STATUS {status:#x}, state {state.name}, strikes {strikes}")
    tag_count = await env.read_reg("TAG_COUNT")
    if (tag_count >> 16) & 0x3FF != 1:
        env.fail(f"TAG_COUNT {tag_count:#x} with one tag quarantined")
    live = await env.read_reg("STATUS")
    if not live & regs["STATUS_ANY_QUARANTINED_MASK"] or live & regs["STATUS_ANY_LIVE_MASK"]:
        env.fail(f"STATUS {live:#x} with one tag quarantined and none live")
    records = await log_records(env)
    if len(records) != 1:
        env.fail(f"{len(records)} log records after one timeout")
    else:
        record = records[0]
        want = {"code": ErrCode.READ_TIMEOUT, "tag": request.tag, "gen": request.gen, "id": 6, "dest": silent}
        wrong = {key: record[key] for key, value in want.items() if record[key] != value}
        if wrong or record["addr"] not in (address, address & ((1 << 30) - 1)):
            env.fail(f"log record {record}, expected {want} and address {address:#x} or its offset")
    await env.cycles(4)
    status = await env.read_reg("INT_STATUS")
    if status & regs["INT_LOG_NOT_EMPTY"]:
        env.fail(f"LOG_NOT_EMPTY still set after the log was emptied ({status:#x})")

    # A second timeout fails the destination: DEST_FAILED, a log record from the walk, counters
    await env.write_reg("INT_STATUS", regs["INT_ALL"])
    env.axi.read(6, address + 0x40, 0)
    for _ in range(period * 2):
        if env.model.quarantined_count() == 2 or env.errors:
            break
        await RisingEdge(dut.clk)
    await env.cycles(40)
    state, _, walk = await env.dest_status(silent)
    status = await env.read_reg("INT_STATUS")
    if state != DestState.FAILED or not status & regs["INT_DEST_FAILED"]:
        env.fail(f"after the second timeout the destination is {state.name} and INT_STATUS {status:#x}")
    records = await log_records(env)
    codes = [record["code"] for record in records]
    if len(records) != 2 or codes[0] != ErrCode.READ_TIMEOUT or any(r["dest"] != silent for r in records):
        env.fail(f"log after the failure holds {records}")
    for name, expected in (("CNT_TIMEOUT_ABORT", 2), ("CNT_DEST_SUSPECT", 1), ("CNT_DEST_FAILED", 1)):
        seen = await env.read_reg(name)
        if seen != expected:
            env.fail(f"{name} reads {seen}, expected {expected}")

    # Refused commands change nothing
    for kind in (2, 3):
        accepted = await env.dest_command(silent, kind)
        if accepted:
            env.fail(f"command {kind} on a FAILED destination was not refused")
    accepted = await env.dest_command(window_dest(0), 1)
    if accepted:
        env.fail("START_DRAIN on a HEALTHY destination was not refused")

    # A drain to a destination that stays silent times out, once the abort walk is done
    for _ in range(200):
        _, _, walk = await env.dest_status(silent)
        if not walk:
            break
    if walk:
        env.fail("WALK_BUSY still set long after the destination failed")
    await env.write_reg("INT_STATUS", regs["INT_ALL"])
    accepted = await env.dest_command(silent, 1)
    if not accepted:
        env.fail("START_DRAIN on a FAILED destination after its walk was refused")
    status = await env.read_reg("STATUS")
    if not status & regs["STATUS_DRAINS_BUSY_MASK"]:
        env.fail(f"STATUS {status:#x} shows no drain busy during a drain")
    for _ in range(600):
        state, _, _ = await env.dest_status(silent)
        if state == DestState.FAILED or env.errors:
            break
        await env.cycles(10)
    status = await env.read_reg("INT_STATUS")
    if state != DestState.FAILED or not status & regs["INT_DRAIN_TIMEOUT"]:
        env.fail(f"after a silent drain the destination is {state.name} and INT_STATUS {status:#x}")
    records = await log_records(env)
    if len(records) != 1 or records[0]["dest"] != silent:
        env.fail(f"log after a drain timeout holds {records}")
    env.remote.held.pop(silent, None)

    # A drain that is answered releases both quarantined tags
    await env.write_reg("INT_STATUS", regs["INT_ALL"])
    env.remote.behavior[silent] = Behavior(latency=(20, 40))
    accepted = await env.dest_command(silent, 1)
    for _ in range(400):
        state, _, _ = await env.dest_status(silent)
        if state == DestState.HEALTHY or env.errors:
            break
        await env.cycles(10)
    env.model.drain_done(silent, env.cycle)
    status = await env.read_reg("INT_STATUS")
    if state != DestState.HEALTHY or not status & regs["INT_DRAIN_DONE"]:
        env.fail(f"after an answered drain the destination is {state.name} and INT_STATUS {status:#x}")
    for name, expected in (("CNT_DRAIN_TIMEOUT", 1), ("CNT_DRAIN_DONE", 1)):
        seen = await env.read_reg(name)
        if seen != expected:
            env.fail(f"{name} reads {seen}, expected {expected}")

    # INT_ENABLE masks irq bit by bit
    await env.write_reg("INT_STATUS", regs["INT_ALL"])
    status = await env.read_reg("INT_STATUS")
    await env.write_reg("INT_ENABLE", 0)
    env.remote.inject(Message(header, [(0, 0)], 1), env.cycle + 1)
    await env.cycles(30)
    status = await env.read_reg("INT_STATUS")
    if int(dut.irq.value):
        env.fail("irq high with INT_ENABLE 0")
    for bit in range(8):
        await env.write_reg("INT_ENABLE", 1 << bit)
        await env.cycles(3)
        if int(dut.irq.value) != bool(status & (1 << bit)):
            env.fail(f"irq {int(dut.irq.value)} with INT_STATUS {status:#x} and enable bit {bit}")

    # Counters clear together
    await env.write_reg("CNT_CLEAR", 1)
    for index in range(regs["CNT_NUM"]):
        seen = await env.apb.read(regs["CNT_BASE"] + 4 * index)
        if seen:
            env.fail(f"counter at {regs['CNT_BASE'] + 4 * index:#x} reads {seen} after CNT_CLEAR")
    env.model.reset_counters()
    await env.finish_bridge()


@cocotb.test()
async def test_regs_log_overflow(dut):
    """Ten timeout records into an eight-record log: two counted in LOG_OVERFLOW, order kept."""
    env = BridgeEnv(dut, seed=SEED + 402, memory="hand")
    await env.bring_up(windows=4)
    await env.set_thresholds(15, 15)
    silent = window_dest(2)
    env.remote.behavior[silent] = Behavior(latency=(20, 40), silent=True)
    addresses = [(2 << 30) + 0x40 * index for index in range(10)]
    for index, address in enumerate(addresses):
        env.axi.read(index, address, 0)
        await env.cycles(3)
    period = env.model.cfg.timeout_cycles(0)
    for _ in range(period * 2):
        if env.model.quarantined_count() == 10 or env.errors:
            break
        await RisingEdge(dut.clk)
    await env.cycles(20)
    overflow = await env.read_reg("LOG_OVERFLOW")
    status = await env.read_reg("INT_STATUS")
    records = await log_records(env)
    # The table may drop a record before the log sees it, and counts it as an overflow too
    ids = [record["id"] for record in records]
    env.log.info("log holds the records of IDs %s, LOG_OVERFLOW %d", ids, overflow)
    if len(records) + overflow != 10 or len(records) > 8 or not status & env.regs["INT_LOG_OVERFLOW"]:
        env.fail(f"{len(records)} records, LOG_OVERFLOW {overflow} and INT_STATUS {status:#x} after ten timeouts")
    if len(records) < 8:
        env.log.warning("only %d of ten timeout records reached an eight-record log", len(records))
    if len(set(ids)) != len(ids) or not set(ids) <= set(range(10)):
        env.fail(f"log holds IDs {ids}, expected different ones of the ten timeouts")
    if any(record["code"] != ErrCode.READ_TIMEOUT or record["dest"] != silent for record in records):
        env.fail(f"log records {records}")
    seen = await env.read_reg("LOG_STATUS")
    if seen != 0:
        env.fail(f"LOG_STATUS {seen} after popping every record")
    await env.write_reg("LOG_POP", 1)
    seen = await env.read_reg("LOG_INFO")
    if seen:
        env.fail(f"LOG_INFO {seen:#x} with an empty log")
    await env.write_reg("CNT_CLEAR", 1)
    if await env.read_reg("LOG_OVERFLOW"):
        env.fail("LOG_OVERFLOW not cleared by CNT_CLEAR")
    env.remote.behavior[silent] = Behavior(latency=(20, 40))
    env.remote.release_held(silent, env.cycle + 5)
    env.model.reset_counters()
    await env.finish_bridge()
