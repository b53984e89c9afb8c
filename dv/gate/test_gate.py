"""Four instances of the synthesized netlist on one ring: reset from unknown state, then one top-level test."""

import sys
from pathlib import Path

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge

# The top-level bench's modules import each other by their plain names
sys.path.insert(0, str(Path(__file__).resolve().parent.parent / "top"))

import test_top  # noqa: E402
from tb_types import CONTROL_RESET_N, CONTROL_WIDTH, NODES  # noqa: E402

CLOCK_NS = 12.5
RESET_CYCLES = 4
CHECK_CYCLES = 64

# Inputs held idle
IDLE_INPUTS = ("tb_control_i", "tb_fetch_req_i", "tb_load_req_i", "tb_store_req_i", "tb_retire_tag_i",
               "tb_fence_req_i", "tb_csr_write_i")
APB_IDLE = ("psel", "penable", "pwrite", "paddr", "pwdata", "pstrb", "pprot")
AXI_IDLE = ("awready", "wready", "bvalid", "bid", "bresp", "arready", "rvalid", "rid", "rdata", "rresp",
            "rlast")

# Outputs that must be known from the first clock edge in reset on
# tb_status_o holds every instance's readies, response valids, fence handshakes,
# interrupt and AXI read handshakes.
CONTROL_OUTPUTS = ["tb_status_o", "tb_ring_o", "tb_enclave_o"]
for node in range(NODES):
    CONTROL_OUTPUTS += [f"apb{node}_pready", f"apb{node}_pslverr"]
    CONTROL_OUTPUTS += [f"axi{node}_{name}" for name in ("awvalid", "wvalid", "bready", "arvalid", "rready")]

# Outputs that are low while an instance is in reset
QUIET_IN_RESET = ["tb_status_o"]
for node in range(NODES):
    QUIET_IN_RESET += [f"axi{node}_{name}" for name in ("awvalid", "wvalid", "bready", "arvalid", "rready")]


def unknown_outputs(dut):
    return [f"{name}={dut._id(name, extended=False).value}" for name in CONTROL_OUTPUTS
            if not dut._id(name, extended=False).value.is_resolvable]


@cocotb.test()
async def reset_from_unknown(dut):
    """Every control output is known in reset and after it, with no register given a start value."""
    for name in IDLE_INPUTS:
        dut._id(name, extended=False).value = 0
    for node in range(NODES):
        for name in APB_IDLE:
            dut._id(f"apb{node}_{name}", extended=False).value = 0
        for name in AXI_IDLE:
            dut._id(f"axi{node}_{name}", extended=False).value = 0
    cocotb.start_soon(Clock(dut.clk_i, CLOCK_NS, unit="ns").start())

    for cycle in range(RESET_CYCLES):
        await RisingEdge(dut.clk_i)
        await FallingEdge(dut.clk_i)
        unknown = unknown_outputs(dut)
        assert not unknown, f"reset cycle {cycle}: unknown outputs {', '.join(unknown)}"
        busy = [name for name in QUIET_IN_RESET if "1" in str(dut._id(name, extended=False).value)]
        assert not busy, f"reset cycle {cycle}: outputs asserted in reset: {', '.join(busy)}"

    release = 0
    for node in range(NODES):
        release |= 1 << (node * CONTROL_WIDTH + CONTROL_RESET_N)
    await RisingEdge(dut.clk_i)
    dut.tb_control_i.value = release

    for cycle in range(CHECK_CYCLES):
        await FallingEdge(dut.clk_i)
        unknown = unknown_outputs(dut)
        assert not unknown, f"cycle {cycle} after reset: unknown outputs {', '.join(unknown)}"
    dut._log.info(f"{len(CONTROL_OUTPUTS)} control outputs known in {RESET_CYCLES} reset cycles "
                  f"and {CHECK_CYCLES} cycles after")


@cocotb.test()
async def top_first_cycle_after_reset(dut):
    """The top-level test of requests, fences and APB reads in the first cycle after each reset."""
    await test_top.first_cycle_after_reset.func(dut)
