"""Netlist leaves reset with every output and every macro enable known."""

import os
from pathlib import Path

import cocotb
from cocotb.clock import Clock
from cocotb.handle import ValueObjectBase
from cocotb.triggers import FallingEdge, RisingEdge

import watchdog

RESET_CYCLES = 16
SETTLE_CYCLES = 8
# idle cycles after the first check in which every output is checked again
IDLE_CYCLES = int(os.environ.get("TN_GATE_IDLE_CYCLES", "0"))

# macros of the netlist, listed by run_gate.py, and their enables
MACROS = os.environ.get("TN_GATE_MACROS")
ENABLES = {
    "fakeram7_256x256": ("ce_in", "we_in"),
    "fakeregfile_128x64": ("ren_in", "wen_in"),
}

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


def child(scope, name):
    # The escaped names of the netlist contain dots, which a lookup by name would take as
    # scopes, so each scope on the way is listed instead. Icarus gives the names unescaped.
    scope._discover_all()
    if name not in scope._sub_handles:
        raise KeyError(f"no {name} in {scope._path}")
    return scope._sub_handles[name]


def macro_enables(dut):
    """The enable pins of every listed macro, found by their instance path."""
    pins = {}
    for line in Path(MACROS).read_text().splitlines():
        kind, *path = line.split("\t")
        handle = dut
        for name in path:
            handle = child(handle, name)
        for pin in ENABLES[kind]:
            pins[".".join([*path, pin])] = child(handle, pin)
    return pins


def unknown_enables(pins):
    return [f"{name}={handle.value}" for name, handle in pins.items()
            if not handle.value.is_resolvable]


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
    pins = {}
    if MACROS:
        pins = macro_enables(dut)
        assert pins, f"no macros listed in {MACROS}"
        dut._log.info(f"checking {len(pins)} enable pins of {len(pins) // 2} macros")
    unknown = unknown_outputs(dut) + unknown_enables(pins)
    assert not unknown, f"unknown {SETTLE_CYCLES} cycles after reset: {unknown}"

    for cycle in range(IDLE_CYCLES):
        await FallingEdge(dut.i_clk)
        unknown = unknown_outputs(dut) + unknown_enables(pins)
        assert not unknown, f"unknown {SETTLE_CYCLES + cycle + 1} cycles after reset: {unknown}"
