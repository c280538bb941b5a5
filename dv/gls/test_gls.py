"""Netlist tests: reset from an unknown start, then mixed traffic against the reference model."""

import os

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge

from atl_bridge_env import FAR_SOURCES, BridgeEnv
from atl_env import CLOCK_NS, Env
from test_bridge import mixed_traffic
from test_bridge import randomize_latency as randomize_bridge_latency
from test_top import random_traffic, randomize_latency

SEED = int(os.environ.get("ATL_SEED", "1"))
TOP = os.environ["COCOTB_TOPLEVEL"]
BRIDGE = TOP == "atl_bridge_top"

RESET_CYCLES = 10
IDLE_CYCLES = 1000

CONTROL_OUTPUTS = [
    "s_axi_arready",
    "s_axi_awready",
    "s_axi_wready",
    "s_axi_rvalid",
    "s_axi_bvalid",
    "tl_tx_d_valid",
    "tl_tx_h_valid",
    "tl_rx_credit_vc0",
    "tl_rx_credit_vc1",
    "tl_ready",
    "lp_req",
    "apb_pready",
    "apb_pslverr",
    "irq",
]
MASTER_OUTPUTS = ["m_axi_arvalid", "m_axi_awvalid", "m_axi_wvalid", "m_axi_rready", "m_axi_bready"]

INPUTS = [
    "src_node",
    "s_axi_awid", "s_axi_awaddr", "s_axi_awlen", "s_axi_awsize", "s_axi_awburst", "s_axi_awlock",
    "s_axi_awcache", "s_axi_awprot", "s_axi_awvalid",
    "s_axi_wdata", "s_axi_wstrb", "s_axi_wlast", "s_axi_wvalid",
    "s_axi_arid", "s_axi_araddr", "s_axi_arlen", "s_axi_arsize", "s_axi_arburst", "s_axi_arlock",
    "s_axi_arcache", "s_axi_arprot", "s_axi_arvalid",
    "apb_psel", "apb_penable", "apb_pwrite", "apb_paddr", "apb_pwdata", "apb_pstrb", "apb_pprot",
    "lk_tx_credit_vc0", "lk_tx_credit_vc1",
    "lk_rx_d_valid", "lk_rx_d_sop", "lk_rx_d_eop", "lk_rx_d_vc", "lk_rx_d_hdr", "lk_rx_d_data", "lk_rx_d_be",
    "lk_rx_h_valid", "lk_rx_h_hdr",
    "lp_ack",
]
MASTER_INPUTS = [
    "m_axi_awready", "m_axi_wready", "m_axi_arready",
    "m_axi_bid", "m_axi_bresp", "m_axi_bvalid",
    "m_axi_rid", "m_axi_rdata", "m_axi_rresp", "m_axi_rlast", "m_axi_rvalid",
]
READY_INPUTS = ["s_axi_rready", "s_axi_bready"]


def control_outputs():
    return CONTROL_OUTPUTS + (MASTER_OUTPUTS if BRIDGE else [])


def unknown_outputs(dut):
    return [name for name in control_outputs() if not getattr(dut, name).value.is_resolvable]


@cocotb.test()
async def test_reset_from_x(dut):
    """Every control output is known once reset has been held, and stays known while idle."""
    # This test must run first, while every flop and macro still holds X
    for name in INPUTS + (MASTER_INPUTS if BRIDGE else []):
        getattr(dut, name).value = 0
    for name in READY_INPUTS:
        getattr(dut, name).value = 1
    dut.rst_n.value = 0
    cocotb.start_soon(Clock(dut.clk, CLOCK_NS, unit="ns").start())

    for _ in range(RESET_CYCLES):
        await RisingEdge(dut.clk)
    await FallingEdge(dut.clk)
    unknown = unknown_outputs(dut)
    assert not unknown, f"unknown after {RESET_CYCLES} reset cycles: {', '.join(unknown)}"

    dut.rst_n.value = 1
    seen = {}
    ready_cycle = None
    for cycle in range(IDLE_CYCLES):
        await FallingEdge(dut.clk)
        for name in unknown_outputs(dut):
            seen.setdefault(name, cycle)
        if ready_cycle is None and dut.tl_ready.value.is_resolvable and int(dut.tl_ready.value):
            ready_cycle = cycle
    dut._log.info("tl_ready rose %s cycles after reset", ready_cycle)
    assert not seen, "unknown after reset: " + ", ".join(f"{name} (cycle {cycle})" for name, cycle in seen.items())
    assert ready_cycle is not None, f"tl_ready did not rise within {IDLE_CYCLES} cycles"


@cocotb.test()
async def test_traffic(dut):
    """Reads and writes with R and B backpressure, checked against the reference model."""
    if BRIDGE:
        env = BridgeEnv(dut, seed=SEED + 100, memory="ram")
        env.preload_ram(64)
        await env.bring_up()
        randomize_bridge_latency(env, range(8), 10, 60)
        env.axi.set_ready(0.8, env.rng)
        await mixed_traffic(env, 120, 120, far_lines=64, far_sources=FAR_SOURCES)
        await env.finish_bridge()
        answered = len(env.far.answered)
        assert answered == 120, f"{answered} inbound requests answered of 120"
    else:
        env = Env(dut, seed=SEED)
        await env.bring_up()
        windows = list(range(16))
        randomize_latency(env, windows, 10, 60)
        env.axi.set_ready(0.7, env.rng)
        await random_traffic(env, 200, list(range(24)), windows)
        await env.finish()
    env.log.info("AXI completions %d", env.axi.completed)
