"""Byte strobes on the registers and read-back of address map entries, on either build."""

import os

import cocotb

from atl_bridge_env import BridgeEnv
from atl_defs import MsgType

SEED = int(os.environ.get("ATL_SEED", "1"))

BYTE_STROBES = (0x1, 0x2, 0x4, 0x8)
SESSION_VALID = 1 << 31
MAP_VALID = 1 << 10
CLASS_SELECT = 1 << 16

# Plain registers of the register map: the bits that its fields cover,
# whether zero is outside the legal range, and the reset value
PLAIN_REGISTERS = {
    "SESSION": (0x0000000F, False, 0),
    "WINDOW_SHIFT": (0x0000003F, False, 30),
    "APERTURE_LO": (0xFFFFFFFF, False, 0),
    "APERTURE_HI": (0xFFFFFFFF, False, 0),
    "TIMEBASE_DIV": (0x0000FFFF, True, 1),
    "HEALTH_THRESH": (0x00000F0F, False, 0x402),
    "DRAIN_TIMEOUT": (0x0000FFFF, False, 8400),
    "IDLE_CYCLES": (0x0000FFFF, False, 64),
    "EPOCH_TICKS0": (0x0000FFFF, True, 105),
    "EPOCH_TICKS1": (0x0000FFFF, True, 105),
    "EPOCH_TICKS2": (0x0000FFFF, True, 105),
    "EPOCH_TICKS3": (0x0000FFFF, True, 105),
    "LOCAL_BASE_LO": (0xFFFFFFFF, False, 0),
    "LOCAL_BASE_HI": (0xFFFFFFFF, False, 0),
    "LOCAL_EPOCH_TICKS": (0x0000FFFF, True, 105),
    "INT_ENABLE": (0x000000FF, False, 0),
    "TBL_INDEX": (0x000103FF, False, 0),
    "DEST_SEL": (0x000003FF, False, 0),
}

# The registers left out above take an unselected byte as zero (TBL_DATA,
# DEST_CMD, INT_STATUS, LOG_POP and CNT_CLEAR, checked by their own rules in
# test_strobes_action_registers) or are read-only, where a write of any
# strobe is ignored and test_regs already checks that.

# A full word, then one byte of another value
STROBE_PATTERNS = (
    (0xFFFFFFFF, 0x00000000),
    (0x00000000, 0xFFFFFFFF),
    (0x5AC33CA5, 0xA53CC35A),
)
CHAIN_START = 0x96E1A53C


def merge_bytes(old, new, strobe):
    mask = 0
    for byte in range(4):
        if (strobe >> byte) & 1:
            mask |= 0xFF << (8 * byte)
    return (old & ~mask) | (new & mask)


async def write(env, name, value, strobe=0xF):
    _, error, _ = await env.probe.write(env.regs[name], value & 0xFFFFFFFF, strobe)
    if error is None:
        env.fail(f"write of {name} got no PREADY")
    elif error:
        env.fail(f"write of {name} completed with PSLVERR")


async def read(env, name):
    value, error, _ = await env.probe.read(env.regs[name])
    if value is None:
        env.fail(f"read of {name} got no PREADY")
        return -1
    if error:
        env.fail(f"read of {name} completed with PSLVERR")
    return value


async def expect(env, name, expected, what):
    seen = await read(env, name)
    if seen != expected:
        env.fail(f"{name} {what} reads {seen:#010x}, expected {expected:#010x}")
    return seen


async def start(dut, seed):
    env = BridgeEnv(dut, seed=seed, memory="hand")
    await env.reset()
    await env.wait_ready()
    return env


@cocotb.test()
async def test_strobes_issue_cases(dut):
    """TBL_INDEX and DEST_SEL keep the bytes that PSTRB does not select."""
    env = await start(dut, SEED + 3100)

    # Each case from a full write of 0x000103FF
    for strobe, expected in ((0x1, 0x00010300), (0x2, 0x000100FF), (0x4, 0x000003FF), (0x8, 0x000103FF)):
        await write(env, "TBL_INDEX", 0x000103FF)
        await write(env, "TBL_INDEX", 0, strobe)
        await expect(env, "TBL_INDEX", expected, f"after 0x000103ff and then 0 with PSTRB {strobe:#x}")

    await write(env, "DEST_SEL", 0x3FF)
    await write(env, "DEST_SEL", 0, 0x1)
    await expect(env, "DEST_SEL", 0x300, "after 0x3ff and then 0 with PSTRB 0x1")

    # The merged index is the one that TBL_DATA reaches
    for entry, value in ((0x300, MAP_VALID | 0x0AB), (0x3FF, MAP_VALID | 0x155)):
        await write(env, "TBL_INDEX", entry)
        await write(env, "TBL_DATA", value)
    await write(env, "TBL_INDEX", 0x3FF)
    await write(env, "TBL_INDEX", 0, 0x1)
    await expect(env, "TBL_DATA", MAP_VALID | 0x0AB, "of map entry 0x300, reached by a one-byte TBL_INDEX write")
    env.check_errors()


@cocotb.test()
async def test_strobes_plain_registers(dut):
    """Every plain register: a full word, then each single-byte PSTRB with another value."""
    env = await start(dut, SEED + 3101)
    for name, (fields, nonzero, reset_value) in PLAIN_REGISTERS.items():
        await expect(env, name, reset_value, "before its first write")
        valid = SESSION_VALID if name == "SESSION" else 0

        for full, other in STROBE_PATTERNS:
            for strobe in BYTE_STROBES:
                merged = merge_bytes(full, other, strobe)
                if nonzero and not (full & fields and merged & fields):
                    continue
                await write(env, name, full)
                await expect(env, name, (full & fields) | valid, f"written {full:#010x}")
                await write(env, name, other, strobe)
                await expect(env, name, (merged & fields) | valid,
                             f"written {full:#010x} and then {other:#010x} with PSTRB {strobe:#x}")

        # One chain of single-byte writes, each byte changed to its complement
        current = CHAIN_START
        await write(env, name, current)
        await expect(env, name, (current & fields) | valid, f"written {current:#010x}")
        for strobe in BYTE_STROBES:
            other = ~current & 0xFFFFFFFF
            current = merge_bytes(current, other, strobe)
            await write(env, name, other, strobe)
            await expect(env, name, (current & fields) | valid,
                         f"in the chain from {CHAIN_START:#010x}, after {other:#010x} with PSTRB {strobe:#x}")

        # Back to the reset value, so that no timebase, threshold or index
        # written here reaches the next register. SESSION.VALID stays set.
        await write(env, name, reset_value)
        await expect(env, name, reset_value | valid, "written its reset value")
    env.check_errors()


async def command(env, value, strobe, limit=200):
    await write(env, "DEST_CMD", value, strobe)
    for _ in range(limit):
        status = await read(env, "DEST_CMD")
        if status < 0 or not status & env.regs["DEST_CMD_BUSY_MASK"]:
            return status
    env.fail(f"DEST_CMD stays busy after {value:#010x} with PSTRB {strobe:#x}")
    return status


async def dest_state(env, dest):
    await write(env, "DEST_SEL", dest)
    return (await read(env, "DEST_STATUS")) & env.regs["DEST_STATUS_STATE_MASK"]


@cocotb.test()
async def test_strobes_action_registers(dut):
    """TBL_DATA, DEST_CMD, INT_STATUS, LOG_POP and CNT_CLEAR take an unselected byte as zero."""
    env = await start(dut, SEED + 3102)
    regs = env.regs
    failed, healthy = regs["DEST_STATE_FAILED"], regs["DEST_STATE_HEALTHY"]

    # DEST_CMD: destination and command of the selected bytes only.
    # FORCE_FAIL is command 0, so a cleared command byte fails the destination.
    cases = (
        (0x000203AB, 0x1, 0x0AB, 0),
        (0x00020155, 0x2, 0x100, 0),
        (0x000201FF, 0x4, 0x000, regs["HCMD_CLEAR"]),
        (0x010201FF, 0x8, 0x000, 0),
    )
    for value, strobe, dest, kind in cases:
        expected = dest | (kind << regs["DEST_CMD_KIND_SHIFT"])
        status = await command(env, value, strobe)
        if status != expected:
            env.fail(f"DEST_CMD after {value:#010x} with PSTRB {strobe:#x} reads {status:#010x}, expected "
                     f"{expected:#010x} (destination {dest:#x}, command {kind}, not refused)")
        state = await dest_state(env, dest)
        want = healthy if kind == regs["HCMD_CLEAR"] else failed
        if state != want:
            env.fail(f"destination {dest:#x} in state {state} after {value:#010x} with PSTRB {strobe:#x}, "
                     f"expected {want}")
    for dest in (0x1FF, 0x155, 0x3AB):
        state = await dest_state(env, dest)
        if state != healthy:
            env.fail(f"destination {dest:#x}, named only in unselected bytes, is in state {state}")

    # Three failures, three records in order, and the interrupt causes
    for _ in range(50):
        if await read(env, "LOG_STATUS") == 3:
            break
    await expect(env, "LOG_STATUS", 3, "after three forced failures")
    await expect(env, "LOG_DEST", 0x0AB, "of the oldest record")
    await expect(env, "CNT_DEST_FAILED", 3, "after three forced failures")
    causes = regs["INT_DEST_FAILED"] | regs["INT_LOG_NOT_EMPTY"]
    await expect(env, "INT_STATUS", causes, "after three forced failures")

    # INT_STATUS: only a selected byte clears
    await write(env, "INT_STATUS", 0xFFFFFFFF, 0xE)
    await expect(env, "INT_STATUS", causes, "after 0xffffffff with PSTRB 0xe")
    await write(env, "INT_STATUS", 0xFFFFFF00 | regs["INT_DEST_FAILED"], 0x1)
    await expect(env, "INT_STATUS", regs["INT_LOG_NOT_EMPTY"], "after DEST_FAILED cleared with PSTRB 0x1")

    # LOG_POP and CNT_CLEAR act on any write, whatever the bytes carry
    await write(env, "LOG_POP", 0, 0x4)
    await expect(env, "LOG_STATUS", 2, "after a pop with PSTRB 0x4")
    await expect(env, "LOG_DEST", 0x100, "after one pop")
    await write(env, "LOG_POP", 0xFFFFFFFF, 0x8)
    await expect(env, "LOG_STATUS", 1, "after a pop with PSTRB 0x8")
    await expect(env, "LOG_DEST", 0x000, "after two pops")
    await write(env, "CNT_CLEAR", 0, 0x1)
    await expect(env, "CNT_DEST_FAILED", 0, "after CNT_CLEAR written 0 with PSTRB 0x1")

    # TBL_DATA on the address map: bits 9:0 DEST, bit 10 VALID
    await write(env, "TBL_INDEX", 37)
    for strobe, expected in ((0x1, 0x0AB), (0x2, 0x600), (0x4, 0x000), (0x8, 0x000)):
        await write(env, "TBL_DATA", MAP_VALID | 0x1FF)
        await expect(env, "TBL_DATA", MAP_VALID | 0x1FF, "of map entry 37 written 0x5ff")
        await write(env, "TBL_DATA", 0xFFFFF6AB, strobe)
        await expect(env, "TBL_DATA", expected, f"of map entry 37 after 0xfffff6ab with PSTRB {strobe:#x}")

    # TBL_DATA on the class table: bits 1:0 CLASS
    await write(env, "TBL_INDEX", CLASS_SELECT | 200)
    for strobe, expected in ((0x1, 2), (0x2, 0), (0x4, 0), (0x8, 0)):
        await write(env, "TBL_DATA", 3)
        await expect(env, "TBL_DATA", 3, "of class entry 200 written 3")
        await write(env, "TBL_DATA", 0xFFFFFF02, strobe)
        await expect(env, "TBL_DATA", expected, f"of class entry 200 after 0xffffff02 with PSTRB {strobe:#x}")
    env.check_errors()


MAP_ENTRIES = (3, 551, 1023)


@cocotb.test()
async def test_map_valid_clear_readback(dut):
    """A map entry written with VALID 0 reads back its destination."""
    env = await start(dut, SEED + 3103)
    for entry in MAP_ENTRIES:
        await write(env, "TBL_INDEX", entry)
        await write(env, "TBL_DATA", 0x42A)
        await expect(env, "TBL_DATA", 0x42A, f"of map entry {entry} written 0x42a")
        await write(env, "TBL_DATA", 0x142)
        await expect(env, "TBL_DATA", 0x142, f"of map entry {entry} written 0x42a and then 0x142")
    env.check_errors()


@cocotb.test()
async def test_map_stage_then_valid(dut):
    """A destination staged with VALID 0 and made valid by read-modify-write takes the window's requests."""
    env = BridgeEnv(dut, seed=SEED + 3104, memory="hand")
    await env.bring_up(windows=2)
    staged = {3: 0x142, 551: 0x2B7, 1023: 0x3C9}
    sent = []

    def on_transmit(message, cycle):
        if message.header.mtype in (MsgType.RD_REQ, MsgType.WR_REQ):
            sent.append((message.header.addr, message.header.dst, message.header.mtype))

    # Ahead of the model, which stops at a message it cannot match
    env.link.tx_listeners.insert(0, on_transmit)

    for entry, dest in staged.items():
        await env.write_reg("TBL_INDEX", entry)
        await env.write_reg("TBL_DATA", dest)
        env.model.write_map(entry, False, dest)

    # Unmapped while staged, so these complete with DECODE
    for entry in staged:
        env.axi.read(1, (entry << 30) + 0x40, 0)
    if not await env.wait_quiet():
        env.check_errors()

    # Read-modify-write sets VALID
    for entry, dest in staged.items():
        await env.write_reg("TBL_INDEX", entry)
        value = await env.read_reg("TBL_DATA")
        if value != dest:
            env.fail(f"map entry {entry} staged with destination {dest:#x} reads {value:#x}")
        await env.write_reg("TBL_DATA", value | MAP_VALID)
        env.model.write_map(entry, True, dest)

    # The model matches each request message to its AXI request by destination and offset
    sent.clear()
    offsets = {}
    for index, entry in enumerate(staged):
        offsets[entry] = (0x80 * (index + 1), 0x1000 + 0x40 * index)
        env.axi.read(2, (entry << 30) + offsets[entry][0], 0)
        env.axi.write(3, (entry << 30) + offsets[entry][1], 0)
    await env.finish()
    for entry, dest in staged.items():
        messages = [(MsgType(mtype).name, seen) for addr, seen, mtype in sent if addr in offsets[entry]]
        if sorted(messages) != [("RD_REQ", dest), ("WR_REQ", dest)]:
            env.fail(f"requests to window {entry} went out as {messages}, expected a read and a write to "
                     f"destination {dest:#x}")
    env.check_errors()
