#!/usr/bin/env python3
# Register port case generator

import os
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import dof_fixed as fx  # noqa: E402
import gen_cases as gc  # noqa: E402

CASE_FILES = ["register_port.json"]

# Register map of the specification: offset, name, access, reset value, bits of its fields
GLOBAL_REGISTERS = [
    (0x000, "ID", "RO", 0x444F4602, 0xFFFFFFFF),
    (0x004, "STATUS", "RO", 0, 0xFFFF01F7),
    (0x008, "PROGRESS", "RO", 0, 0x00F31F1F),
    (0x00C, "DONE_COUNT", "RO", 0, 0xFFFFFFFF),
    (0x010, "LAST_STATUS", "RO", 0, 0xFFFF007F),
    (0x014, "LAST_CYCLES", "RO", 0, 0xFFFFFFFF),
    (0x018, "IRQ_STATUS", "W1C", 0, 0x0000007F),
    (0x01C, "IRQ_ENABLE", "RW", 0, 0x0000007F),
    (0x020, "ERRLOG_COUNT", "RO", 0, 0xFFFF001F),
    (0x024, "ERRLOG_HEAD", "RO", 0, 0xFFFF3FFF),
    (0x028, "ERRLOG_POP", "WO", 0, 0),
    (0x02C, "ABORT", "WO", 0, 0),
    (0x030, "QUEUE_FLUSH", "WO", 0, 0),
    (0x034, "CTX_INVALIDATE", "WO", 0, 0),
]
JOB_REGISTERS = [(0x040 + 8 * index + 4 * high, "JOB_%s_%s" % (name, "HI" if high else "LO"), "RW", 0,
                  0xFF if high else 0xFFFFFFFF)
                 for index, name in enumerate(("PREV", "CUR", "NEXT", "PRIOR", "MASK", "OUT", "STATS"))
                 for high in (0, 1)]
JOB_REGISTERS += [(0x078, "JOB_CTRL", "RW", 0, 0x03FFFFFF), (0x07C, "JOB_PUSH", "WO", 0, 0)]
CONTEXT_REGISTERS = [
    (0x00, "STATE", 0xFFFF0001),
    (0x04, "UPDATES", 0x0000FFFF),
    (0x08, "BASE_LO", 0xFFFFFFFF),
    (0x0C, "BASE_HI", 0x000000FF),
    (0x10, "SIZE", 0x1FFF1FFF),
    (0x14, "STRIDE", 0x00FFFFFF),
]
PARAM_REGISTERS = [
    (0x00, "FRAME_SIZE", 0, 0x1FFF1FFF),
    (0x04, "FORMAT", 0x30, 0x00000031),
    (0x08, "FRAME_STRIDE", 0, 0x00FFFFFF),
    (0x0C, "MASK_STRIDE", 0, 0x00FFFFFF),
    (0x10, "FLOW_STRIDE", 0, 0x00FFFFFF),
    (0x14, "PASSES", 0x422, 0x00000FFF),
    (0x18, "SOLVER", 0x3, 0x00000013),
    (0x1C, "ALPHA_SQ", 0x10000, 0x00FFFFFF),
    (0x20, "LAMBDA_SQ", 0x10000, 0x00FFFFFF),
    (0x24, "STOP_THRESH", 0, 0x0000FFFF),
    (0x28, "DIV_THRESH", 0, 0x0000FFFF),
    (0x2C, "REJECT_THRESH", 0, 0x0000FFFF),
    (0x30, "GRAD", 0x00330102, 0x00FFFFFF),
    (0x34, "SAT_CODE", 0, 0x0FFF00FF),
    (0x38, "CONF", 0x0008, 0x00000F0F),
    (0x3C, "STATS", 0x5, 0x0000000F),
    (0x40, "WTIMEOUT", 0, 0xFFFFFFFF),
    (0x44, "FB_ALPHA", 0x028F, 0x0000FFFF),
    (0x48, "FB_BETA", 0x0008, 0x0000FFFF),
    (0x4C, "FB_CONF_CAP", 0, 0x000000FF),
]
REGISTERS = {name: (offset, access, reset, bits) for offset, name, access, reset, bits in GLOBAL_REGISTERS + JOB_REGISTERS}
for camera, base in enumerate(fx.CONTEXT_BASE):
    for offset, name, bits in CONTEXT_REGISTERS:
        REGISTERS["CTX%d_%s" % (camera, name)] = (base + offset, "RO", 0, bits)
for param_set, base in enumerate(fx.PARAM_BASE):
    for offset, name, reset, bits in PARAM_REGISTERS:
        REGISTERS["SET%d_%s" % (param_set, name)] = (base + offset, "RW", reset, bits)
BY_OFFSET = {offset: name for name, (offset, _, _, _) in REGISTERS.items()}

# Offsets outside the map: the gaps, the two empty words of each context, the end of each set, the
# top of the space and offsets that a partial decode would take for mapped registers
UNMAPPED = [0x038, 0x03C, 0x098, 0x09C, 0x0B8, 0x0BC, 0x0D8, 0x0DC, 0x0F8, 0x0FC, 0x150, 0x154, 0x17C, 0x1D0,
            0x1FC, 0x250, 0x27C, 0x2D0, 0x2FC, 0x300, 0x31C, 0x34C, 0x380, 0x400, 0x41C, 0x7FC, 0x800, 0x834,
            0x840, 0x878, 0x880, 0x8A0, 0x900, 0x918, 0xA00, 0xC1C, 0xFFC]

REG_PROGRESS = 0x008
REG_LAST_CYCLES = 0x014
REG_IRQ_ENABLE = 0x01C
REG_ABORT = gc.REG_ABORT
IRQ_ALL = 0x7F
LOST_MAX = 0xFFFF

# An illegal job completes in its decision cycle, ten cycles after its start
ILLEGAL_CYCLES = 10

# Cycles of the span from a push to the read of LAST_CYCLES that lie outside the job: the push
# write, the STATUS reads of WAIT_IDLE after the completion and the read itself, each with the
# register driver's random gaps
SPAN_SLACK = 64


def lane_mask(strobe):
    return sum(0xFF << (8 * lane) for lane in range(4) if strobe >> lane & 1)


class Builder(gc.Builder):
    """Adds register map, strobe, interrupt and handshake steps with a model of every register."""

    def __init__(self, case, folder):
        super().__init__(case, folder)
        self.registers = {}
        self.staged = None
        self.reset_registers()

    def reset_registers(self):
        self.registers = {offset: reset for offset, access, reset, _ in REGISTERS.values() if access == "RW"}

    def address(self, name):
        if isinstance(name, int):
            return name
        return REGISTERS[name][0]

    # Model of the register port
    def value_of(self, offset):
        """Value a read of a mapped register returns in the modelled state."""
        sc = self.sc
        name = BY_OFFSET[offset]
        access = REGISTERS[name][1]
        if access == "RW":
            return self.registers[offset]
        if access == "WO":
            return 0
        if name == "IRQ_STATUS":
            return sc.irq
        if name == "ERRLOG_COUNT":
            return len(sc.errlog) | (min(sc.lost, LOST_MAX) << 16)
        if name == "ERRLOG_HEAD":
            if not sc.errlog:
                return 0
            code, tx, ty, tag = sc.errlog[0]
            return code | (tx << 4) | (ty << 9) | (tag << 16)
        if name == "ID":
            return REGISTERS[name][2]
        if name.startswith("CTX"):
            camera = int(name[3])
            return sc.contexts[camera].to_regs()[offset - fx.CONTEXT_BASE[camera]]
        if name == "DONE_COUNT":
            return sc.done_count
        if name in ("PROGRESS", "LAST_STATUS", "LAST_CYCLES") and sc.last_status is None and not sc.pending:
            return 0
        if name == "LAST_STATUS":
            tag, status, _ = sc.last_status
            return (tag << 16) | status | fx.STATUS_DONE
        if name == "STATUS":
            running = sc.pending[0]["job"].tag if sc.pending else 0
            queued = max(0, len(sc.pending) - 1)
            return int(bool(sc.pending)) | (int(bool(sc.errlog)) << 2) | (queued << 4) | (running << 16)
        raise ValueError("case %s: the model does not know what %s reads" % (sc.name, name))

    def apply_write(self, offset, value, strobe=0xF):
        """Response of a write and its effect on the modelled state."""
        sc = self.sc
        offset &= ~3
        name = BY_OFFSET.get(offset)
        if name is None:
            return gc.RESP_SLVERR
        access = REGISTERS[name][1]
        bits = REGISTERS[name][3]
        if access == "RW":
            if name.startswith("SET") and sc.set_in_use(int(name[3])):
                sc.log(fx.LOG_SET_IN_USE, int(name[3]), 0, 0)
                return gc.RESP_SLVERR
            lanes = lane_mask(strobe)
            self.registers[offset] = (self.registers[offset] & ~lanes | value & lanes) & bits
        elif name == "IRQ_STATUS":
            if strobe & 1:
                sc.irq &= ~value & IRQ_ALL
        elif name == "ERRLOG_POP":
            sc.errlog = sc.errlog[1:]
        elif name == "ABORT":
            if sc.pending:
                raise ValueError("case %s: use the abort step while a job runs" % sc.name)
            sc.irq |= gc.IRQ_ABORT_IGNORED
            sc.log(fx.LOG_ABORT_IGNORED, 0, 0, value & 0xFFFF)
        elif name == "QUEUE_FLUSH":
            if value & 1:
                sc.pending = sc.pending[:1]
        elif name == "CTX_INVALIDATE":
            sc.contexts = fx.invalidate_contexts(sc.contexts, value & 0xF)
        elif name == "JOB_PUSH":
            raise ValueError("case %s: use the job step to push" % sc.name)
        return gc.RESP_OKAY

    def modelled_write(self, address, value, strobe=0xF):
        """Write with the response of the model, which takes the write."""
        self.sc.write(address, value, self.apply_write(address, value, strobe), strobe)

    def modelled_read(self, address):
        """Read with the modelled value as the expected data."""
        self.sc.read(address, self.value_of(address & ~3))

    # Register map steps
    def op_reset_values(self, step):
        """Read every register of the map at its reset value."""
        sc = self.sc
        sc.comment("every register at its reset value")
        for name, (offset, _, reset, _) in REGISTERS.items():
            sc.read(offset, reset)

    def op_read_only_writes(self, step):
        """Write ones to every read-only register and find every register unchanged."""
        sc = self.sc
        sc.comment("writes to read-only registers are answered OKAY and change nothing")
        names = [name for name, (_, access, _, _) in REGISTERS.items() if access == "RO"]
        for name in names:
            sc.write(REGISTERS[name][0], 0xFFFFFFFF)
        for name in names:
            self.modelled_read(REGISTERS[name][0])

    def op_write_only_reads(self, step):
        sc = self.sc
        sc.comment("write-only registers read zero")
        for name, (offset, access, _, _) in REGISTERS.items():
            if access == "WO":
                sc.read(offset, 0)

    def op_read_write_fields(self, step):
        """Write ones, zero and a pattern to every read-write register and read back its fields."""
        rng = np.random.default_rng(step.get("seed", 1))
        self.sc.comment("read-write registers keep their fields and read zero in unlisted bits")
        names = [name for name, (_, access, _, _) in REGISTERS.items() if access == "RW"]
        for name in names:
            offset = REGISTERS[name][0]
            for value in (0xFFFFFFFF, 0, int(rng.integers(0, 1 << 32))):
                self.modelled_write(offset, value)
                self.modelled_read(offset)

    def op_low_address_bits(self, step):
        """Write and read registers at addresses with the low two bits set."""
        rng = np.random.default_rng(step.get("seed", 2))
        self.sc.comment("the low two address bits are ignored")
        for name in step["registers"]:
            offset = self.address(name)
            for low in (1, 2, 3):
                self.modelled_write(offset | low, int(rng.integers(0, 1 << 32)))
                self.modelled_read(offset | (3 - low))
                self.modelled_read(offset)

    def op_unmapped(self, step):
        """Read and write outside the map, then find the mapped registers unchanged."""
        sc = self.sc
        sc.comment("reads outside the map return SLVERR and zero, writes SLVERR and change nothing")
        for offset in UNMAPPED:
            sc.emit("RE %03x %d %08x" % (offset, gc.RESP_SLVERR, 0))
        for offset in UNMAPPED:
            self.modelled_write(offset, 0xFFFFFFFF)
        for name, (offset, access, _, _) in REGISTERS.items():
            if access == "RW" or name in ("IRQ_STATUS", "ERRLOG_COUNT", "STATUS"):
                self.modelled_read(offset)

    def op_strobes(self, step):
        """Write read-write registers under every single-lane and two-lane strobe pattern."""
        rng = np.random.default_rng(step.get("seed", 3))
        self.sc.comment("byte strobes select the lanes of read-write fields")
        for name in step["registers"]:
            offset = self.address(name)
            self.modelled_write(offset, 0xFFFFFFFF)
            for strobe in (0x0, 0x1, 0x2, 0x4, 0x8, 0x5, 0xA, 0x3, 0xC):
                self.modelled_write(offset, int(rng.integers(0, 1 << 32)), strobe)
                self.modelled_read(offset)

    # Single accesses that follow the model
    def op_write(self, step):
        self.modelled_write(self.address(step["register"]), step["value"], step.get("strobe", 0xF))

    def op_check(self, step):
        """Read registers at their modelled values."""
        for name in step["registers"]:
            self.modelled_read(self.address(name))

    def op_irq_enable(self, step):
        super().op_irq_enable(step)
        self.registers[REG_IRQ_ENABLE] = step["value"] & IRQ_ALL

    def op_irq_level(self, step):
        """The interrupt is high exactly when an enabled status bit is set."""
        level = int(bool(self.sc.irq & self.registers[REG_IRQ_ENABLE]))
        self.sc.emit("IRQ %d %d" % (level, step.get("cycles", 4)))

    def op_abort(self, step):
        """Abort with a strobe pattern and ones in the unlisted bits."""
        sc = self.sc
        tag = step["tag"]
        strobe = step.get("strobe", 0xF)
        value = (step.get("high", 0) << 16) | tag
        running = sc.pending[0] if sc.pending else None
        sc.write(REG_ABORT, value, gc.RESP_OKAY, strobe)
        if running is not None and running["job"].tag == tag:
            sc.pass_check = False
            running["aborted"] = True
        else:
            sc.irq |= gc.IRQ_ABORT_IGNORED
            sc.log(fx.LOG_ABORT_IGNORED, 0, 0, tag)

    def op_aborts(self, step):
        """Ignored aborts with consecutive tags, while idle."""
        for tag in range(step["first"], step["first"] + step["count"]):
            self.modelled_write(REG_ABORT, tag)

    def op_flush(self, step):
        self.modelled_write(gc.REG_QUEUE_FLUSH, step.get("value", 1), step.get("strobe", 0xF))

    def op_job(self, step):
        super().op_job(step)
        self.staged = self.job_for(step)
        for offset, value in self.staged.to_regs().items():
            self.registers[offset] = value

    def op_params(self, step):
        param_set = step.get("set", 0)
        refused = self.sc.set_in_use(param_set) if step.get("refused") is None else step["refused"]
        super().op_params(step)
        if not refused:
            for offset, value in self.sc.params[param_set].to_regs().items():
                self.registers[gc.PARAM_BASE[param_set] + offset] = value

    def op_param_write(self, step):
        param_set = step["set"]
        refused = self.sc.set_in_use(param_set) if "refused" not in step else step["refused"]
        super().op_param_write(step)
        if not refused:
            offset = gc.PARAM_BASE[param_set] + gc.PARAM_OFFSETS[step["reg"]]
            self.registers[offset] = step["value"] & REGISTERS[BY_OFFSET[offset]][3]

    def op_wait_idle(self, step):
        """Wait for idle and, for a span begun at a push, bound the job's LAST_CYCLES by it."""
        if "span" not in step:
            super().op_wait_idle(step)
            return
        sc = self.sc
        sc.wait_idle(step.get("cycles"))
        sc.emit("READ_SPAN %s %03x %d" % (step["span"], REG_LAST_CYCLES, SPAN_SLACK))
        sc.complete_all()
        sc.check_registers()

    def op_last_job(self, step):
        """The outcome of the last completed job, done bit included, and the cycle count of an illegal one."""
        sc = self.sc
        tag, status, _ = sc.last_status
        sc.read(gc.REG_LAST_STATUS, (tag << 16) | status | fx.STATUS_DONE)
        if status & fx.STATUS_ILLEGAL:
            sc.read(REG_LAST_CYCLES, ILLEGAL_CYCLES)

    def op_reset(self, step):
        super().op_reset(step)
        self.reset_registers()

    # Accesses that meet on the register port
    def op_write_and_read(self, step):
        """A write and a read presented together; the read returns the value before the write."""
        sc = self.sc
        write = self.address(step["write"])
        read = self.address(step["read"])
        expected = self.value_of(read)
        if self.apply_write(write, step["value"]) != gc.RESP_OKAY:
            raise ValueError("case %s: the write of a write_and_read step must be answered OKAY" % sc.name)
        sc.emit("WRITE_AND_READ %03x %08x %03x %08x" % (write, step["value"], read, expected))

    def op_write_pair(self, step):
        """A second write presented while the first one's response is held."""
        sc = self.sc
        offsets = [self.address(name) for name, _ in step["writes"]]
        values = [value for _, value in step["writes"]]
        for offset, value in zip(offsets, values):
            if self.apply_write(offset, value) != gc.RESP_OKAY:
                raise ValueError("case %s: both writes of a write_pair step must be answered OKAY" % sc.name)
        sc.emit("WRITE_PAIR %03x %08x %03x %08x %d" % (offsets[0], values[0], offsets[1], values[1],
                                                      step.get("hold", 6)))

    def op_read_pair(self, step):
        """A second read presented while the first one's data is held."""
        offsets = [self.address(name) for name in step["reads"]]
        values = [self.value_of(offset) for offset in offsets]
        self.sc.emit("READ_PAIR %03x %08x %03x %08x %d" % (offsets[0], values[0], offsets[1], values[1],
                                                          step.get("hold", 6)))

    def op_progress(self, step):
        """Read PROGRESS inside passes of the running job, named per tile in raster order.

        A point is "measure" for the prior measurement at the coarsest level, whose pass field is 0,
        or a level, for that level's next pass of the tile. The points of a level start from the
        tile's first pass of that level, so the pass field counts them from 1.
        """
        sc = self.sc
        params = sc.pending[0]["params"]
        coarsest = params.levels - 1
        for tx, ty, *points in step["tiles"]:
            count = {}
            for point in points:
                if point == "measure":
                    level, number = coarsest, 0
                else:
                    level = int(point)
                    count[level] = count.get(level, 0) + 1
                    number = count[level]
                sc.emit("WAIT_PASS %d 1 %d" % (level, step.get("limit", 400000)))
                sc.emit("WAIT %d" % step.get("settle", 200))
                sc.read(REG_PROGRESS, tx | (ty << 8) | (level << 16) | (number << 20))

    def op_aborts_repeated(self, step):
        """Many ignored aborts of one tag, while idle; the lost count saturates."""
        sc = self.sc
        tag = step["tag"]
        for _ in range(step["count"]):
            self.apply_write(REG_ABORT, tag)
        sc.lost = min(sc.lost, LOST_MAX)
        sc.emit("WRITE_REPEAT %d %03x %08x %d" % (step["count"], REG_ABORT, tag, gc.RESP_OKAY))

    # Parts of accesses left for a reset
    def op_write_address_only(self, step):
        self.sc.emit("WRITE_ADDRESS_ONLY %03x" % self.address(step["register"]))

    def op_write_data_only(self, step):
        self.sc.emit("WRITE_DATA_ONLY %08x" % step["value"])

    def op_write_unanswered(self, step):
        offset = self.address(step["register"])
        resp = self.apply_write(offset, step["value"])
        self.sc.emit("WRITE_UNANSWERED %03x %08x %d" % (offset, step["value"], resp))

    def op_read_unanswered(self, step):
        offset = self.address(step["register"])
        resp = gc.RESP_OKAY if offset & ~3 in BY_OFFSET else gc.RESP_SLVERR
        self.sc.emit("READ_UNANSWERED %03x %d" % (offset, resp))

    def op_staging(self, step):
        """The staging registers keep the last staged job after its push."""
        for offset, value in self.staged.to_regs().items():
            self.sc.read(offset, value)


def main():
    return gc.main_for_case_files("Write the register port test cases", CASE_FILES, Builder)


if __name__ == "__main__":
    sys.exit(main())
