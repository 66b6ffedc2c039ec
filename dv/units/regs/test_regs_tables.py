"""pxt_regs: calibration address registers and the template table port"""

import random
from collections import deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, Timer

from regs_bench import R

CLK_NS = 3
CAL_REGISTERS = {
    # name: (reset, implemented bits, low bits that refuse)
    "CAL_OFFSET_BASE": (0, 0xFFFFFFFF, 0x7),
    "CAL_GAIN_BASE": (0, 0xFFFFFFFF, 0x7),
    "CAL_STRIDE": (0, 0xFFFF, 0x7),
    "CAL_BAD_BASE": (0, 0xFFFFFFFF, 0x7),
    "CAL_BAD_COUNT": (0, 0xFFFF, 0x0),
}
CAL_OUTPUTS = {
    "CAL_OFFSET_BASE": "cal_offset_base",
    "CAL_GAIN_BASE": "cal_gain_base",
    "CAL_STRIDE": "cal_stride",
    "CAL_BAD_BASE": "cal_bad_base",
    "CAL_BAD_COUNT": "cal_bad_count",
}
IRQ_TMPL_REFUSED = R["IRQ_TMPL_REFUSED"]
TABLE_SIZE = 9


def tmpl_addr(species, row, col):
    return R["TMPL_BASE"] + 0x400 * species + 0x40 * row + 4 * col


def signed16(value):
    value &= 0xFFFF
    return value - 0x10000 if value & 0x8000 else value


class Transfer:
    def __init__(self, addr, write, data=0, strobe=0xF, at_setup=None, at_wait=None):
        self.addr = addr
        self.write = write
        self.data = data
        self.strobe = strobe
        self.at_setup = at_setup or {}
        self.at_wait = at_wait or {}
        self.setup_cycle = None
        self.end_cycle = None
        self.slverr = None
        self.rdata = None
        self.wait_states = 0
        self.set_at_setup = None
        self.flight_at_setup = None
        self.aborted = False

    def __repr__(self):
        kind = f"write {self.data:#x}" if self.write else "read"
        return f"{kind} at {self.addr:#06x} (setup cycle {self.setup_cycle})"


class TablesBench:
    """APB requester, matcher-side responder and a cycle-level picture of the set state.

    Every input is driven just after a falling edge and every output is read
    half a cycle later, so one loop iteration is one clock cycle."""

    def __init__(self, dut, seed, ready_probability=1.0, max_latency=1, hold_ready=0):
        self.dut = dut
        self.log = dut._log
        self.rng = random.Random(seed)
        self.ready_probability = ready_probability
        self.max_latency = max_latency
        self.hold_ready = hold_ready
        self.cycle = 0
        self.errors = []
        self.queue = deque()
        self.current = None
        self.phase = "idle"
        self.pulses = {}
        self.store = {}
        self.rows_written = set()
        self.read_due = None
        self.taken = []
        self.active_set = 0
        self.in_flight = [0, 0]
        self.done_pending = [0, 0]
        self.refused = 0
        self.irq_status = 0
        self.held = 0
        self.request_seen = None
        self.running = False

    def error(self, message):
        self.errors.append(f"cycle {self.cycle}: {message}")
        self.log.error("cycle %d: %s", self.cycle, message)

    def expect(self, condition, message):
        if not condition:
            self.error(message)
        return condition

    async def start(self):
        dut = self.dut
        dut.rst_n.value = 0
        for name in ("psel", "penable", "pwrite", "paddr", "pwdata", "pstrb", "pprot", "capture",
                     "frame_start", "frame_start_set", "frame_done", "frame_done_set", "tmpl_ready",
                     "tmpl_rvalid", "tmpl_rdata"):
            getattr(dut, name).value = 0
        Clock(dut.clk, CLK_NS, unit="ns").start()
        for _ in range(4):
            await FallingEdge(dut.clk)
        dut.rst_n.value = 1
        await FallingEdge(dut.clk)
        self.running = True
        cocotb.start_soon(self.run())

    def pulse(self, cycle, **signals):
        self.pulses.setdefault(cycle, {}).update(signals)

    async def transfer(self, addr, write, data=0, strobe=0xF, at_setup=None, at_wait=None):
        item = Transfer(addr, write, data, strobe, at_setup, at_wait)
        self.queue.append(item)
        while item.end_cycle is None and not item.aborted:
            await FallingEdge(self.dut.clk)
        return item

    async def wait_idle(self):
        while self.queue or self.current is not None:
            await FallingEdge(self.dut.clk)

    async def cycles(self, count):
        for _ in range(count):
            await FallingEdge(self.dut.clk)

    # One cycle: drive inputs, settle, check outputs, update the picture
    async def run(self):
        dut = self.dut
        while self.running:
            await FallingEdge(dut.clk)
            self.cycle += 1
            inputs = {"capture": 0, "frame_start": 0, "frame_start_set": 0, "frame_done": 0,
                      "frame_done_set": 0, "tmpl_rvalid": 0}
            inputs.update(self.pulses.pop(self.cycle, {}))
            setup = None

            # APB phases
            if self.phase == "access":
                dut.penable.value = 1
                if self.current.at_wait and self.current.wait_states == self.current.at_wait.get("after", -1):
                    inputs.update({k: v for k, v in self.current.at_wait.items() if k != "after"})
            elif self.queue:
                setup = self.queue.popleft()
                self.current = setup
                setup.setup_cycle = self.cycle
                dut.psel.value = 1
                dut.penable.value = 0
                dut.pwrite.value = int(setup.write)
                dut.paddr.value = setup.addr
                dut.pwdata.value = setup.data if setup.write else self.rng.getrandbits(32)
                dut.pstrb.value = setup.strobe if setup.write else 0
                dut.pprot.value = self.rng.randrange(8)
                inputs.update(setup.at_setup)
            else:
                dut.psel.value = 0
                dut.penable.value = 0

            # Matcher side: ready, and read data after the latency drawn
            if self.held:
                ready = 0
                self.held -= 1
            else:
                ready = int(self.rng.random() < self.ready_probability)
                if not ready and self.hold_ready:
                    self.held = self.rng.randint(1, self.hold_ready)
            if self.read_due is not None and self.read_due[0] == self.cycle:
                _, key = self.read_due
                inputs["tmpl_rvalid"] = 1
                inputs["tmpl_rdata"] = self.store.get(key, self.unwritten_value(key))
                self.read_due = None
            for name, value in inputs.items():
                getattr(dut, name).value = value
            dut.tmpl_ready.value = ready
            await Timer(1, unit="ns")

            # Set state as it stands in this cycle: a frame start counts from its own
            # cycle, a frame done until its own cycle
            for flight_set in (0, 1):
                self.in_flight[flight_set] -= self.done_pending[flight_set]
                self.done_pending[flight_set] = 0
            if inputs["frame_start"]:
                self.in_flight[inputs["frame_start_set"]] += 1
            if inputs["frame_done"]:
                self.done_pending[inputs["frame_done_set"]] += 1
            if setup is not None:
                setup.set_at_setup = 1 - self.active_set
                setup.flight_at_setup = self.in_flight[1 - self.active_set]
            self.check_request(ready)
            self.check_apb(inputs)
            if inputs["capture"]:
                self.active_set ^= 1
            self.expect(int(dut.cfg_tmpl_set.value) == self.active_set or inputs["capture"],
                        f"active set {int(dut.cfg_tmpl_set.value)}, expected {self.active_set}")

    def unwritten_value(self, key):
        """What the RAM returns for a cell never written: anything but zero."""
        return (hash(key) * 0x9E37) & 0xFFFF or 0x8001

    def check_request(self, ready):
        dut = self.dut
        if not int(dut.tmpl_valid.value):
            self.request_seen = None
            return
        request = (int(dut.tmpl_write.value), int(dut.tmpl_set.value), int(dut.tmpl_species.value),
                   int(dut.tmpl_row.value), int(dut.tmpl_col.value), int(dut.tmpl_data.value))
        transfer = self.current
        if transfer is None or transfer.setup_cycle == self.cycle:
            self.error(f"template request {request} outside an access phase")
            return
        self.expect(self.read_due is None, "template request while a read is unanswered")
        self.request_seen = request
        if not ready:
            return
        write, req_set, species, row, col, data = request
        offset = transfer.addr - R["TMPL_BASE"]
        want = [int(transfer.write), transfer.set_at_setup, offset // 0x400, offset % 0x400 // 0x40,
                offset % 0x40 // 4]
        want_data = transfer.data & 0xFFFF

        # The first write to a row since reset walks all nine columns
        row_key = tuple(want[1:4])
        if transfer.write and not hasattr(transfer, "fill_col"):
            transfer.fill_col = 0 if row_key not in self.rows_written else None
            self.rows_written.add(row_key)
        if transfer.write and transfer.fill_col is not None:
            if transfer.fill_col != want[4]:
                want_data = 0
            want[4] = transfer.fill_col
            transfer.fill_col = transfer.fill_col + 1 if transfer.fill_col < TABLE_SIZE - 1 else None
        want = tuple(want)
        self.expect((write, req_set, species, row, col) == want,
                    f"{transfer}: request (write, set, species, row, col) {request[:5]}, expected {want}")
        if transfer.write:
            self.expect(data == want_data, f"{transfer}: request data {data:#x}, expected {want_data:#x}")
        key = (req_set, species, row, col)
        self.taken.append((self.cycle, transfer))
        transfer.taken_cycle = self.cycle
        if write:
            self.store[key] = data
        else:
            self.read_due = (self.cycle + self.rng.randint(1, self.max_latency), key)
            transfer.answer_cycle = self.read_due[0]

    def check_apb(self, inputs):
        dut = self.dut
        transfer = self.current
        if transfer is None:
            return
        if transfer.setup_cycle == self.cycle:
            self.phase = "access"
            return
        if not int(dut.pready.value):
            transfer.wait_states += 1
            if transfer.wait_states > 200:
                self.error(f"{transfer}: no pready after 200 wait states")
                transfer.aborted = True
                self.current = None
                self.phase = "idle"
            return
        transfer.slverr = int(dut.pslverr.value)
        transfer.rdata = int(dut.prdata.value)
        transfer.end_cycle = self.cycle
        self.current = None
        self.phase = "idle"
        if R["TMPL_BASE"] <= transfer.addr <= R["TMPL_END"]:
            self.judge(transfer)

    def judge(self, transfer):
        """pslverr, wait states, read data and the refusal count of one finished access."""
        offset = transfer.addr - R["TMPL_BASE"]
        row, col = offset % 0x400 // 0x40, offset % 0x40 // 4
        mapped = row < TABLE_SIZE and col < TABLE_SIZE and transfer.addr % 4 == 0
        partial = transfer.write and transfer.strobe != 0xF
        refused = transfer.write and mapped and not partial and transfer.flight_at_setup > 0
        accepted = mapped and not partial and not refused
        self.expect(transfer.slverr == int(not accepted),
                    f"{transfer}: pslverr {transfer.slverr}, expected {int(not accepted)} "
                    f"(mapped {mapped}, frames in flight on set {transfer.set_at_setup}: "
                    f"{transfer.flight_at_setup})")
        if refused:
            self.refused += 1
            self.irq_status |= IRQ_TMPL_REFUSED
        if not accepted:
            self.expect(transfer.wait_states == 0, f"{transfer}: {transfer.wait_states} wait states when refused")
            self.expect(not hasattr(transfer, "taken_cycle"), f"{transfer}: refused, but a request was made")
            return
        if not hasattr(transfer, "taken_cycle"):
            self.error(f"{transfer}: completed without a request")
            return
        if transfer.write:
            self.expect(transfer.end_cycle == transfer.taken_cycle + 1,
                        f"{transfer}: taken in cycle {transfer.taken_cycle}, pready in {transfer.end_cycle}")
        else:
            self.expect(transfer.end_cycle == transfer.answer_cycle + 1,
                        f"{transfer}: answered in cycle {transfer.answer_cycle}, pready in {transfer.end_cycle}")
            key = (transfer.set_at_setup, offset // 0x400, row, col)
            want = 0
            if key[:3] in self.rows_written:
                want = signed16(self.store[key]) & 0xFFFFFFFF
            self.expect(transfer.rdata == want, f"{transfer}: read {transfer.rdata:#x}, expected {want:#x}")

    async def read_reg(self, name):
        item = await self.transfer(R[name], False)
        self.expect(item.slverr == 0 and item.wait_states == 0, f"read of {name}: pslverr {item.slverr}, "
                                                                f"{item.wait_states} wait states")
        return item.rdata

    async def write_reg(self, name, value, strobe=0xF):
        item = await self.transfer(R[name] if isinstance(name, str) else name, True, value, strobe)
        self.expect(item.wait_states == 0, f"write of {name}: {item.wait_states} wait states")
        return item.slverr

    async def check_counts(self, label):
        count = await self.read_reg("CNT_TMPL_REFUSED")
        self.expect(count == self.refused, f"{label}: CNT_TMPL_REFUSED {count}, expected {self.refused}")
        status = await self.read_reg("IRQ_STATUS")
        self.expect(status & IRQ_TMPL_REFUSED == self.irq_status & IRQ_TMPL_REFUSED,
                    f"{label}: IRQ_STATUS {status:#x}, TMPL_REFUSED expected {bool(self.irq_status)}")
        self.log.info("%s: %d writes refused so far, IRQ_STATUS %#x", label, count, status)

    async def frame_start(self, flight_set):
        await self.wait_idle()
        self.pulse(self.cycle + 2, frame_start=1, frame_start_set=flight_set)
        await self.cycles(3)

    async def frame_done(self, flight_set):
        await self.wait_idle()
        self.pulse(self.cycle + 2, frame_done=1, frame_done_set=flight_set)
        await self.cycles(3)

    async def commit(self):
        """COMMIT, then a capture a few cycles later as ingest would raise it."""
        assert await self.write_reg("CTRL", 2) == 0
        await self.cycles(2)
        self.pulse(self.cycle + 2, capture=1)
        await self.cycles(4)

    def finish(self):
        self.running = False
        if self.errors:
            shown = "\n".join(self.errors[:20])
            raise AssertionError(f"{len(self.errors)} check(s) failed:\n{shown}")


def random_coefficients(rng, count):
    cells = [(s, r, c) for s in range(4) for r in range(TABLE_SIZE) for c in range(TABLE_SIZE)]
    return [(cell, rng.getrandbits(32)) for cell in rng.sample(cells, count)]


@cocotb.test()
async def cal_registers(dut):
    """Calibration address registers: reset values, read-back, refused values and strobes"""
    bench = TablesBench(dut, 51)
    await bench.start()
    rng = bench.rng
    values = {}
    for name, (reset, mask, _) in CAL_REGISTERS.items():
        got = await bench.read_reg(name)
        bench.expect(got == reset, f"{name} reset value {got:#x}, expected {reset:#x}")
        values[name] = reset
    for name in ("CAL_CTRL", "CAL_OFFSET", "CAL_GAIN"):
        await bench.read_reg(name)
    dut._log.info("reset values read")

    for round_number in range(6):
        for name, (_, mask, refuse) in CAL_REGISTERS.items():
            value = rng.getrandbits(32)
            if rng.random() < 0.5:
                value &= ~refuse
            error = await bench.write_reg(name, value)
            want_error = int(bool(value & refuse))
            bench.expect(error == want_error, f"write {value:#x} to {name}: pslverr {error}, expected {want_error}")
            if not want_error:
                values[name] = value & mask
            strobe = rng.choice((0x0, 0x1, 0x3, 0x7, 0xE, 0x8))
            error = await bench.write_reg(name, rng.getrandbits(32) & ~refuse, strobe)
            bench.expect(error == 1, f"write to {name} with strobe {strobe:#x} taken")
        await bench.cycles(2)
        for name, output in CAL_OUTPUTS.items():
            got = await bench.read_reg(name)
            bench.expect(got == values[name], f"{name} = {got:#x}, expected {values[name]:#x}")
            port = int(getattr(dut, output).value)
            bench.expect(port == values[name], f"{output} = {port:#x}, expected {values[name]:#x}")
        dut._log.info("round %d: %s", round_number, ", ".join(f"{k}={v:#x}" for k, v in values.items()))

    # MAP_ENABLE reaches the live parameters
    for value in (1, 0xFFFFFFFF, 0, 0xFFFFFFFE):
        assert await bench.write_reg("CAL_CTRL", value) == 0
        await bench.cycles(1)
        got = await bench.read_reg("CAL_CTRL")
        bench.expect(got == value & 1, f"CAL_CTRL {got:#x} after writing {value:#x}")
        bench.expect(int(dut.live_cal_enable.value) == value & 1, "live cal_enable does not follow CAL_CTRL")
    bench.finish()


@cocotb.test()
async def template_write_read(dut):
    """Coefficients written and read back with the matcher holding ready and answering late"""
    bench = TablesBench(dut, 52, ready_probability=0.6, max_latency=6, hold_ready=12)
    await bench.start()
    rng = bench.rng
    written = random_coefficients(rng, 120)
    for (species, row, col), value in written:
        await bench.transfer(tmpl_addr(species, row, col), True, value)
    dut._log.info("%d coefficients written", len(written))
    rng.shuffle(written)
    for (species, row, col), _ in written:
        await bench.transfer(tmpl_addr(species, row, col), False)
    dut._log.info("%d coefficients read back", len(written))

    # Unmapped rows and columns, partial strobes and misaligned addresses
    for species in range(4):
        for row, col in ((9, 0), (0, 9), (15, 15), (9, 9), (12, 3)):
            await bench.transfer(tmpl_addr(species, row, col), True, rng.getrandbits(32))
            await bench.transfer(tmpl_addr(species, row, col), False)
    for strobe in (0x0, 0x3, 0xC, 0x7):
        await bench.transfer(tmpl_addr(1, 2, 3), True, rng.getrandbits(32), strobe)
    await bench.transfer(tmpl_addr(2, 2, 2) + 2, False)
    await bench.transfer(tmpl_addr(2, 2, 2) + 1, True, 5)
    await bench.transfer(tmpl_addr(1, 2, 3), False)
    waits = sum(item.wait_states for _, item in bench.taken)
    dut._log.info("%d requests taken, %d wait states in all", len(bench.taken), waits)
    await bench.check_counts("after unmapped accesses")
    bench.expect(bench.refused == 0, "a refusal was expected with no frame in flight")
    bench.finish()


@cocotb.test()
async def template_set_follows_commit(dut):
    """Accesses go to the set the next commit makes active, taken at the setup phase"""
    bench = TablesBench(dut, 53, ready_probability=0.5, max_latency=4, hold_ready=6)
    await bench.start()
    rng = bench.rng
    cells = [(s, r, c) for s in range(4) for r in range(3) for c in range(3)]
    for flip in range(3):
        for species, row, col in cells:
            await bench.transfer(tmpl_addr(species, row, col), True, rng.getrandbits(16) | flip << 15)
        status = await bench.read_reg("STATUS")
        bench.expect((status >> 2) & 1 == bench.active_set, f"STATUS.TMPL_SET {status >> 2 & 1}")
        await bench.commit()
        for species, row, col in cells:
            await bench.transfer(tmpl_addr(species, row, col), False)
        dut._log.info("flip %d: active set now %d", flip, bench.active_set)

    # Capture in the setup phase, and while the matcher holds ready low
    bench.ready_probability = 0.0
    bench.hold_ready = 0
    for capture_at in ("setup", "wait"):
        assert await bench.write_reg("CTRL", 2) == 0
        value = rng.getrandbits(16)
        if capture_at == "setup":
            write = bench.transfer(tmpl_addr(3, 8, 8), True, value, at_setup={"capture": 1})
        else:
            write = bench.transfer(tmpl_addr(3, 8, 8), True, value, at_wait={"after": 3, "capture": 1})
        task = cocotb.start_soon(write)
        await bench.cycles(10)
        bench.ready_probability = 1.0
        item = await task
        bench.expect(item.slverr == 0, f"{item}: refused")
        bench.ready_probability = 0.0
        dut._log.info("capture in the %s phase: written to set %d, active set now %d",
                      capture_at, item.set_at_setup, bench.active_set)
        bench.expect(item.set_at_setup == bench.active_set, "write went to a set that stays inactive")
    bench.ready_probability = 1.0
    await bench.check_counts("end")
    bench.finish()


@cocotb.test()
async def template_refused_in_flight(dut):
    """Writes refused while a frame of the inactive set is in flight, reads never"""
    bench = TablesBench(dut, 54, ready_probability=0.7, max_latency=3, hold_ready=4)
    await bench.start()
    rng = bench.rng
    assert await bench.write_reg("IRQ_ENABLE", IRQ_TMPL_REFUSED) == 0

    # A frame of the active set does not block the inactive one
    await bench.frame_start(0)
    item = await bench.transfer(tmpl_addr(0, 0, 0), True, 0x1234)
    bench.expect(item.slverr == 0, "write refused while only the active set is in flight")

    # After a commit the old set is inactive while its frame is still in flight
    await bench.commit()
    for _ in range(3):
        await bench.transfer(tmpl_addr(rng.randrange(4), rng.randrange(9), rng.randrange(9)), True,
                             rng.getrandbits(32))
        await bench.transfer(tmpl_addr(0, 0, 0), False)
        await bench.transfer(tmpl_addr(rng.randrange(4), 9, rng.randrange(9)), True, rng.getrandbits(32))
        await bench.transfer(tmpl_addr(rng.randrange(4), 1, 1), True, rng.getrandbits(32), strobe=0x3)
    await bench.check_counts("old set in flight")
    bench.expect(int(dut.irq.value) == 1, "irq low with TMPL_REFUSED set and enabled")

    # Two frames of set 0 in flight, finishing one at a time
    await bench.frame_start(0)
    await bench.frame_done(0)
    item = await bench.transfer(tmpl_addr(1, 1, 1), True, 7)
    bench.expect(item.slverr == 1, "write accepted with one frame of its set still in flight")
    await bench.frame_done(0)
    item = await bench.transfer(tmpl_addr(1, 1, 1), True, 7)
    bench.expect(item.slverr == 0, "write refused after the last frame of its set was done")

    # Setup phase in the cycle of the frame start, then of the frame done
    await bench.wait_idle()
    item = await bench.transfer(tmpl_addr(2, 3, 4), True, 9, at_setup={"frame_start": 1, "frame_start_set": 0})
    bench.expect(item.slverr == 1, "write accepted in the cycle of a frame start of its set")
    item = await bench.transfer(tmpl_addr(2, 3, 4), True, 9,
                                at_setup={"frame_done": 1, "frame_done_set": 0})
    bench.expect(item.slverr == 1, "write accepted in the cycle of the frame done of its set")
    item = await bench.transfer(tmpl_addr(2, 3, 4), True, 10)
    bench.expect(item.slverr == 0, "write refused after the frame done")
    await bench.check_counts("start and done in the setup cycle")

    # Random starts and dones of both sets under traffic
    flight = [0, 0]
    for step in range(60):
        choice = rng.random()
        if choice < 0.2 and max(flight) < 3:
            chosen = rng.randrange(2)
            await bench.frame_start(chosen)
            flight[chosen] += 1
        elif choice < 0.4 and any(flight):
            chosen = rng.choice([k for k in (0, 1) if flight[k]])
            await bench.frame_done(chosen)
            flight[chosen] -= 1
        elif choice < 0.45 and not bench.in_flight[bench.active_set ^ 1]:
            await bench.commit()
        else:
            addr = tmpl_addr(rng.randrange(4), rng.randrange(9), rng.randrange(9))
            await bench.transfer(addr, rng.random() < 0.6, rng.getrandbits(32))
    await bench.check_counts("random traffic")

    # W1C clears the status bit and irq
    assert await bench.write_reg("IRQ_STATUS", IRQ_TMPL_REFUSED) == 0
    bench.irq_status = 0
    await bench.cycles(1)
    bench.expect(int(dut.irq.value) == 0, "irq still high after W1C")
    bench.finish()


@cocotb.test()
async def template_reset(dut):
    """Reset with frames in flight and a template access waiting, then writes accepted"""
    bench = TablesBench(dut, 55, ready_probability=0.0)
    await bench.start()
    await bench.frame_start(1)
    await bench.frame_start(1)
    await bench.transfer(tmpl_addr(0, 1, 1), True, 3)
    await bench.check_counts("before reset")
    task = cocotb.start_soon(bench.transfer(tmpl_addr(1, 1, 1), False))
    await bench.cycles(6)

    # Reset in the wait; the access ends without pready
    dut.rst_n.value = 0
    await bench.cycles(1)
    bench.expect(int(dut.tmpl_valid.value) == 0, "template request held in reset")
    bench.expect(int(dut.pready.value) == 0, "pready in reset")
    if bench.current is not None:
        bench.current.aborted = True
        bench.current = None
    bench.phase = "idle"
    dut.psel.value = 0
    dut.penable.value = 0
    await bench.cycles(3)
    dut.rst_n.value = 1
    await task
    bench.active_set = 0
    bench.rows_written.clear()
    bench.in_flight = [0, 0]
    bench.refused = 0
    bench.irq_status = 0
    bench.ready_probability = 1.0
    await bench.cycles(1)

    # The first access after reset: a template write, which must not be refused
    item = await bench.transfer(tmpl_addr(0, 1, 1), True, 4)
    bench.expect(item.slverr == 0, "write refused after reset, frames in flight were not cleared")
    await bench.check_counts("after reset")
    bench.finish()


@cocotb.test()
async def template_unwritten_reads_zero(dut):
    """Coefficients never written since reset read 0, though the RAM holds other values"""
    bench = TablesBench(dut, 56, ready_probability=0.7, max_latency=3, hold_ready=4)
    await bench.start()
    rng = bench.rng

    async def read_back(cells, label):
        for species, row, col in cells:
            item = await bench.transfer(tmpl_addr(species, row, col), False)
            bench.expect(item.slverr == 0, f"{item}: refused")
        dut._log.info("%s: %d coefficients read", label, len(cells))

    # Nothing written: both sets read 0
    everywhere = [(s, r, c) for s in range(4) for r in range(TABLE_SIZE) for c in range(TABLE_SIZE)]
    await read_back(rng.sample(everywhere, 40), "set 1 before any write")
    await bench.commit()
    await read_back(rng.sample(everywhere, 40), "set 0 before any write")

    # One coefficient of a row: the rest of that row reads 0
    for species, row, col in ((0, 0, 0), (1, 4, 8), (3, 8, 3), (2, 5, 0)):
        value = rng.getrandbits(16) | 1
        await bench.transfer(tmpl_addr(species, row, col), True, value)
        await read_back([(species, row, c) for c in range(TABLE_SIZE)], f"row {row} of species {species}")
        await bench.transfer(tmpl_addr(species, row, (col + 1) % TABLE_SIZE), True, value ^ 0xFFFF)
        await read_back([(species, row, c) for c in range(TABLE_SIZE)], "second write to the row")

    # Reset: the rows written before it read 0 again until written
    await bench.wait_idle()
    dut.rst_n.value = 0
    bench.active_set = 0
    bench.rows_written.clear()
    await bench.cycles(3)
    dut.rst_n.value = 1
    await bench.cycles(2)
    await read_back([(1, 4, c) for c in range(TABLE_SIZE)], "set 1 after reset")
    await bench.transfer(tmpl_addr(1, 4, 2), True, 0x7FFF)
    await read_back([(1, 4, c) for c in range(TABLE_SIZE)], "rewritten after reset")
    bench.finish()
