"""Netlist leaves reset with every output known."""

import os

import cocotb
from cocotb.clock import Clock
from cocotb.handle import ValueObjectBase
from cocotb.triggers import FallingEdge, RisingEdge

import watchdog

RESET_CYCLES = 16
SETTLE_CYCLES = 8
# idle cycles after the first check in which every output is checked again
IDLE_CYCLES = int(os.environ.get("TN_GATE_IDLE_CYCLES", "0"))

# payload outputs and the control output that qualifies them, a payload may stay
# unknown while its qualifier is low
QUALIFIED = {
    "o_rd_cell": "o_rd_req",
    "o_tx_tdata": "o_tx_tvalid",
    "o_tx_tkeep": "o_tx_tvalid",
    "o_tx_tlast": "o_tx_tvalid",
    "o_tx_tuser": "o_tx_tvalid",
    "o_prdata": "o_pready",
}


# flops of the netlist can carry a port name, so only signals count
def signals(dut, prefix):
    return {name: handle for name, handle in sorted(dut._sub_handles.items())
            if name.startswith(prefix) and isinstance(handle, ValueObjectBase)}


def inputs(dut):
    return [handle for name, handle in signals(dut, "i_").items()
            if name not in ("i_clk", "i_rst_n")]


def unknown_outputs(dut):
    outputs = signals(dut, "o_")
    unknown = []
    for name, handle in outputs.items():
        qualifier = QUALIFIED.get(name)
        if qualifier is not None:
            value = outputs[qualifier].value
            if value.is_resolvable and int(value) == 0:
                continue
        if not handle.value.is_resolvable:
            unknown.append(f"{name}={handle.value}")
    return unknown


@cocotb.test()
async def outputs_known_after_reset(dut):
    dut._discover_all()
    cocotb.start_soon(Clock(dut.i_clk, 2, unit="ns").start())
    watchdog.start(dut.i_clk, RESET_CYCLES + SETTLE_CYCLES + IDLE_CYCLES + 4)
    dut.i_rst_n.value = 0
    for handle in inputs(dut):
        handle.value = 0
    for _ in range(RESET_CYCLES):
        await RisingEdge(dut.i_clk)
    await FallingEdge(dut.i_clk)
    dut.i_rst_n.value = 1
    for _ in range(SETTLE_CYCLES):
        await RisingEdge(dut.i_clk)
    await FallingEdge(dut.i_clk)
    assert signals(dut, "o_"), "no output ports found"
    unknown = unknown_outputs(dut)
    assert not unknown, f"outputs unknown {SETTLE_CYCLES} cycles after reset: {unknown}"

    for cycle in range(IDLE_CYCLES):
        await FallingEdge(dut.i_clk)
        unknown = unknown_outputs(dut)
        assert not unknown, \
            f"outputs unknown {SETTLE_CYCLES + cycle + 1} cycles after reset: {unknown}"
