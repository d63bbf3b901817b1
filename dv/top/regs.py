"""Register map of the block and an APB helper that uses it."""

import re
from pathlib import Path

from cocotbext.apb import ApbBus, ApbMaster

GLOBAL = {
    "ID": 0x0000,
    "PARAMS": 0x0004,
    "STATUS": 0x0008,
    "CTRL": 0x000C,
    "IRQ_STATUS": 0x0010,
    "IRQ_MASK": 0x0014,
    "FLUSH": 0x0018,
    "FLUSH_DONE": 0x001C,
    "SHARED_SIZE": 0x0020,
    "DESC_RESERVE": 0x0024,
    "FREE_COUNT": 0x0030,
    "SHARED_USED": 0x0034,
    "HEADROOM_USED": 0x0038,
    "DESC_USED": 0x003C,
}

DROP_COUNT_BASE = 0x0040

PG_BASE = 0x0100
PG_STRIDE = 0x20
PG_FIELDS = {
    "PG_LOSSLESS": 0x00,
    "PG_MIN": 0x04,
    "PG_HEADROOM": 0x08,
    "PG_XOFF": 0x0C,
    "PG_XON": 0x10,
    "PG_ALPHA": 0x14,
    "PG_DESC_XOFF": 0x18,
    "PG_DESC_XON": 0x1C,
}

Q_BASE = 0x0200
Q_STRIDE = 0x20
Q_FIELDS = {
    "Q_LOSSLESS": 0x00,
    "Q_MIN": 0x04,
    "Q_ALPHA_GREEN": 0x08,
    "Q_ALPHA_YELLOW": 0x0C,
    "Q_ALPHA_RED": 0x10,
    "Q_DESC_MIN": 0x14,
    "Q_DESC_ALPHA": 0x18,
    "Q_MARK": 0x1C,
}

SCH_BASE = 0x0400
SCH_STRIDE = 0x08
SCH_FIELDS = {
    "QUANTUM": 0x00,
    "GROUP": 0x04,
}

# per (port, group or class) arrays, eight entries per port in every build
PORT_ARRAYS = {
    "ING_CELLS": 0x1000,
    "ING_DESC": 0x1200,
    "Q_CELLS": 0x2000,
    "Q_DESC": 0x2200,
    "Q_DROP_COUNT": 0x2400,
    "Q_MARK_COUNT": 0x2600,
    "Q_WATERMARK": 0x2800,
}
ENTRIES_PER_PORT = 8

STATUS_INIT_DONE = 1 << 0
CTRL_COMMIT = 1 << 0

DROP_REASONS = {
    "DROP_NONE": 0,
    "DROP_ERROR": 1,
    "DROP_OVERSIZE": 2,
    "DROP_INGRESS": 3,
    "DROP_HEADROOM": 4,
    "DROP_QUEUE_CELLS": 5,
    "DROP_QUEUE_DESC": 6,
    "DROP_DESC_POOL": 7,
    "DROP_FLUSH": 8,
    "DROP_PENDING_FULL": 10,
    "DROP_BAD_DEST": 11,
    "DROP_WATCHDOG": 12,
}
DROP_NAMES = {code: name for name, code in DROP_REASONS.items()}
NUM_DROP_REASONS = 16

# The register section of the specification does not place the multicast
# registers yet, so their addresses and command bits are taken from the C
# header by name. A name missing there fails the access rather than guessing.
HEADER = Path(__file__).resolve().parents[2] / "sw" / "tn_regs.h"
MCAST_GLOBAL = ("GROUP_MASK", "GROUP_CMD", "PEND_USED", "PEND_RESERVE")
MCAST_PG_FIELDS = ("PG_PEND_XOFF", "PG_PEND_XON")


def header_value(name):
    """Value of TN_<name> in the C header, or KeyError."""
    text = HEADER.read_text() if HEADER.exists() else ""
    found = re.search(rf"^#define\s+TN_{name}\s+(0x[0-9A-Fa-f]+|\d+)u?\b", text, re.M)
    if found is None:
        raise KeyError(f"TN_{name} is not defined in sw/tn_regs.h")
    return int(found.group(1), 0)


def address(name, index=None, port=None, entry=None):
    """Byte address of a register by name.

    Global registers take no index. DROP_COUNT takes the reason code. PG_*
    take the priority group, Q_* configuration the class, QUANTUM and GROUP
    the (port, class) pair, and the counter arrays (port, group or class).
    """
    if name in GLOBAL:
        return GLOBAL[name]
    if name == "DROP_COUNT":
        assert 0 <= index < NUM_DROP_REASONS
        return DROP_COUNT_BASE + 4 * index
    if name in PG_FIELDS:
        assert 0 <= index < 8
        return PG_BASE + PG_STRIDE * index + PG_FIELDS[name]
    if name in Q_FIELDS:
        assert 0 <= index < 8
        return Q_BASE + Q_STRIDE * index + Q_FIELDS[name]
    if name in SCH_FIELDS:
        assert 0 <= entry < ENTRIES_PER_PORT
        return SCH_BASE + SCH_STRIDE * (ENTRIES_PER_PORT * port + entry) + SCH_FIELDS[name]
    if name in PORT_ARRAYS:
        assert 0 <= entry < ENTRIES_PER_PORT
        return PORT_ARRAYS[name] + 4 * (ENTRIES_PER_PORT * port + entry)
    if name in MCAST_GLOBAL:
        return header_value(name)
    if name in MCAST_PG_FIELDS:
        assert 0 <= index < 8
        return PG_BASE + PG_STRIDE * index + header_value(name)
    raise KeyError(name)


def default_shared_size(num_ports, num_cells, num_classes):
    return num_cells - 16 * num_ports * num_classes - 72 * num_ports


class Registers:
    """Named register access over cocotbext-apb, plus configuration commit."""

    def __init__(self, dut, clock, seed=1):
        self.apb = ApbMaster(ApbBus.from_prefix(dut, "apb"), clock, seednum=seed)
        self.apb.return_int = True
        self.log = dut._log

    async def read(self, name, index=None, port=None, entry=None, error=False):
        value = await self.apb.read(address(name, index, port, entry), error_expected=error)
        return int(value) if not isinstance(value, int) else value

    async def write(self, name, value, index=None, port=None, entry=None, error=False):
        await self.apb.write(address(name, index, port, entry), value, error_expected=error)

    async def commit(self):
        await self.write("CTRL", CTRL_COMMIT)

    async def configure(self, writes):
        """Write (name, value, keyword arguments) triples to the shadows, then commit."""
        for name, value, where in writes:
            await self.write(name, value, **where)
        await self.commit()

    async def wait_init(self, max_reads=20000):
        for _ in range(max_reads):
            if await self.read("STATUS") & STATUS_INIT_DONE:
                return
        raise AssertionError(f"STATUS.INIT_DONE not set after {max_reads} reads")

    async def write_group(self, group, mask):
        """Stage a port mask, then the write command for the group."""
        await self.write("GROUP_MASK", mask)
        await self.write("GROUP_CMD", header_value("GROUP_CMD_WRITE") | group)

    async def read_group(self, group):
        await self.write("GROUP_CMD", header_value("GROUP_CMD_READ") | group)
        return await self.read("GROUP_MASK")

    async def drop_counts(self):
        return [await self.read("DROP_COUNT", code) for code in range(NUM_DROP_REASONS)]

