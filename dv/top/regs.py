"""Register map of the block and an APB helper that uses it."""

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
    "PEND_RESERVE": 0x0028,
    "PEND_USED": 0x002C,
    "FREE_COUNT": 0x0030,
    "SHARED_USED": 0x0034,
    "HEADROOM_USED": 0x0038,
    "DESC_USED": 0x003C,
    "PEND_WATERMARK": 0x0080,
    "GRP_INDEX": 0x0084,
    "GRP_PORTS": 0x0088,
    "GRP_CMD": 0x008C,
    "GRP_RD_DATA": 0x0090,
    "WD_PRESCALE": 0x0094,
    "WD_STORM_COUNT": 0x0098,
    "ERROR_STATUS": 0x009C,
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

# ingress profile k at PG_BASE + PG_STRIDE * k, egress profile k at Q_BASE + Q_STRIDE * k
NUM_PROFILES = 8

PG_EXTRA_FIELDS = {
    "PEND_XOFF": 0x200,
    "PEND_XON": 0x204,
}

# queue shapers, indexed like the scheduler entries
SHP_BASE = 0x3000
SHP_STRIDE = 0x10
SHP_FIELDS = {
    "MIN_RATE": 0x00,
    "MIN_BURST": 0x04,
    "MAX_RATE": 0x08,
    "MAX_BURST": 0x0C,
}

PORT_SHP_BASE = 0x0C80
PORT_SHP_STRIDE = 0x08
PORT_SHP_FIELDS = {
    "PORT_RATE": 0x00,
    "PORT_BURST": 0x04,
}

WD_BASE = 0x0C00
WD_STRIDE = 0x10
WD_FIELDS = {
    "WD_CTRL": 0x00,
    "WD_TIME": 0x04,
    "WD_RECOVERY": 0x08,
}
WD_STATE_BASE = 0x00C0

# per (port, group or class) configuration arrays
CONFIG_ARRAYS = {
    "PG_PROFILE": 0x0800,
    "Q_PROFILE": 0x0A00,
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

IRQ_BITS = {
    "INIT_DONE": 1 << 0,
    "FLUSH_DONE": 1 << 1,
    "HEADROOM_DROP": 1 << 2,
    "PENDING_FULL": 1 << 3,
    "WD_STORM": 1 << 4,
    "WD_RESTORE": 1 << 5,
    "COUNTER_SAT": 1 << 6,
    "ERROR": 1 << 7,
}

ERROR_BITS = {
    "ERR_ADM_COUNT": 1 << 0,
    "ERR_FL": 1 << 1,
    "ERR_BUF_LINK": 1 << 2,
    "ERR_QM": 1 << 3,
    "ERR_MCR": 1 << 4,
    "ERR_EGR": 1 << 5,
}

GRP_CMD_WRITE = 1
GRP_CMD_READ = 2
GRP_RD_DATA_VALID = 1 << 31
WD_CTRL_ENABLE = 1 << 0
WD_CTRL_DROP = 1 << 1

COUNTER_MAX = 0xFFFFFFFF
RATE_FRAC_W = 16
CLOCK_HZ = 425e6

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


def address(name, index=None, port=None, entry=None):
    """Byte address of a register by name.

    Global registers take no index. DROP_COUNT takes the reason code. PG_*
    and PEND_X* take the ingress profile, Q_* configuration the egress
    profile, WD_CTRL, WD_TIME and WD_RECOVERY the class, WD_STATE and the
    port shaper the port. QUANTUM, GROUP and the queue shapers take the
    (port, class) pair, and PG_PROFILE, Q_PROFILE and the counter arrays
    (port, group or class).
    """
    if name in GLOBAL:
        return GLOBAL[name]
    if name == "DROP_COUNT":
        assert 0 <= index < NUM_DROP_REASONS
        return DROP_COUNT_BASE + 4 * index
    if name in PG_FIELDS:
        assert 0 <= index < NUM_PROFILES
        return PG_BASE + PG_STRIDE * index + PG_FIELDS[name]
    if name in PG_EXTRA_FIELDS:
        assert 0 <= index < NUM_PROFILES
        return PG_BASE + PG_STRIDE * index + PG_EXTRA_FIELDS[name]
    if name in Q_FIELDS:
        assert 0 <= index < NUM_PROFILES
        return Q_BASE + Q_STRIDE * index + Q_FIELDS[name]
    if name in WD_FIELDS:
        assert 0 <= index < 8
        return WD_BASE + WD_STRIDE * index + WD_FIELDS[name]
    if name == "WD_STATE":
        assert 0 <= index < 16
        return WD_STATE_BASE + 4 * index
    if name in PORT_SHP_FIELDS:
        assert 0 <= index < 16
        return PORT_SHP_BASE + PORT_SHP_STRIDE * index + PORT_SHP_FIELDS[name]
    if name in SCH_FIELDS:
        assert 0 <= entry < ENTRIES_PER_PORT
        return SCH_BASE + SCH_STRIDE * (ENTRIES_PER_PORT * port + entry) + SCH_FIELDS[name]
    if name in SHP_FIELDS:
        assert 0 <= entry < ENTRIES_PER_PORT
        return SHP_BASE + SHP_STRIDE * (ENTRIES_PER_PORT * port + entry) + SHP_FIELDS[name]
    if name in PORT_ARRAYS:
        assert 0 <= entry < ENTRIES_PER_PORT
        return PORT_ARRAYS[name] + 4 * (ENTRIES_PER_PORT * port + entry)
    if name in CONFIG_ARRAYS:
        assert 0 <= entry < ENTRIES_PER_PORT
        return CONFIG_ARRAYS[name] + 4 * (ENTRIES_PER_PORT * port + entry)
    raise KeyError(name)


def default_shared_size(num_ports, num_cells, num_classes):
    return num_cells - 16 * num_ports * num_classes - 72 * num_ports


def rate_code(bits_per_second, clock_hz=CLOCK_HZ):
    """Shaper rate field for a rate in wire bits per second, rounded to nearest."""
    return round(bits_per_second / 8 / clock_hz * (1 << RATE_FRAC_W))


def rate_of(code, clock_hz=CLOCK_HZ):
    """Wire bits per second of a shaper rate field."""
    return code * 8 * clock_hz / (1 << RATE_FRAC_W)


class Registers:
    """Named register access over cocotbext-apb, plus configuration commit."""

    def __init__(self, dut, clock, seed=1):
        self.apb = ApbMaster(ApbBus.from_prefix(dut, "apb"), clock, seednum=seed)
        self.apb.return_int = True
        self.log = dut._log
        # called with ("read" or "write", name, index, port, entry, value) after each access
        self.observers = []

    async def read(self, name, index=None, port=None, entry=None, error=False):
        value = await self.apb.read(address(name, index, port, entry), error_expected=error)
        value = int(value) if not isinstance(value, int) else value
        for observer in self.observers:
            observer("read", name, index, port, entry, value)
        return value

    async def write(self, name, value, index=None, port=None, entry=None, error=False):
        await self.apb.write(address(name, index, port, entry), value, error_expected=error)
        for observer in self.observers:
            observer("write", name, index, port, entry, value)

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

    async def drop_counts(self):
        return [await self.read("DROP_COUNT", code) for code in range(NUM_DROP_REASONS)]

    async def write_group(self, group, ports):
        """Replace one group table entry; the write takes effect without a commit."""
        await self.write("GRP_INDEX", group)
        await self.write("GRP_PORTS", ports)
        await self.write("GRP_CMD", GRP_CMD_WRITE)

    async def read_group(self, group, max_reads=1000):
        await self.write("GRP_INDEX", group)
        await self.write("GRP_CMD", GRP_CMD_READ)
        for _ in range(max_reads):
            value = await self.read("GRP_RD_DATA")
            if value & GRP_RD_DATA_VALID:
                return value & 0xFFFF
        raise AssertionError(f"GRP_RD_DATA.VALID not set after {max_reads} reads")

