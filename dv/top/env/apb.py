"""APB requester"""

import random
from collections import deque

from cocotb.triggers import Event

from .signals import Port


class ApbTransfer:
    def __init__(self, addr, write, data=0, strobe=0xF):
        self.addr = addr
        self.write = write
        self.data = data
        self.strobe = strobe
        self.rdata = None
        self.slverr = None
        self.wait_states = 0
        self.aborted = False
        self.start_cycle = None
        self.end_cycle = None
        self.done = Event()

    def __repr__(self):
        kind = f"write {self.data:#010x}" if self.write else "read"
        return f"APB {kind} at {self.addr:#06x}"


class ApbDriver:
    """Setup then access phases, any number of wait states, one transfer at a time.

    A reset in mid-transfer aborts it: the transfer ends without pready and
    the caller sees aborted set."""

    def __init__(self, dut, seed, checker, max_wait=64, idle_probability=0.0):
        self.rng = random.Random(seed)
        self.checker = checker
        self.max_wait = max_wait
        self.idle_probability = idle_probability
        self.sel = Port(dut, "psel")
        self.enable = Port(dut, "penable")
        self.write = Port(dut, "pwrite")
        self.addr = Port(dut, "paddr")
        self.wdata = Port(dut, "pwdata")
        self.strb = Port(dut, "pstrb")
        self.prot = Port(dut, "pprot")
        self.rdata = Port(dut, "prdata")
        self.ready = Port(dut, "pready")
        self.slverr = Port(dut, "pslverr")
        self.queue = deque()
        self.current = None
        self.phase = "idle"
        self.completed = []
        self.wait_state_total = 0

    def submit(self, transfer):
        self.queue.append(transfer)
        return transfer

    async def transfer(self, addr, write, data=0, strobe=0xF):
        item = self.submit(ApbTransfer(addr, write, data, strobe))
        await item.done.wait()
        return item

    def idle(self):
        for port in (self.sel, self.enable, self.write, self.addr, self.wdata, self.strb, self.prot):
            port.force_set(0)

    def abort(self, cycle):
        """Reset arrived: end the transfer in flight, and drop those still queued, without a response.

        A queued poll of the host would otherwise start in the first cycle
        after the reset, ahead of the access that the test offers there."""
        pending = ([self.current] if self.current is not None else []) + list(self.queue)
        self.queue.clear()
        self.current = None
        for transfer in pending:
            transfer.aborted = True
            transfer.end_cycle = cycle
            transfer.done.set()
        self.phase = "idle"
        self.sel.set(0)
        self.enable.set(0)

    def sample(self, cycle, in_reset):
        if self.phase != "access":
            return
        if in_reset:
            return
        transfer = self.current
        if self.ready.get() == 1:
            transfer.slverr = self.slverr.get()
            transfer.rdata = self.rdata.get()
            if not transfer.write and transfer.rdata is None:
                self.checker.error(cycle, f"{transfer}: prdata unknown")
            transfer.end_cycle = cycle
            self.completed.append(transfer)
            self.current = None
            self.phase = "done"
            transfer.done.set()
        else:
            transfer.wait_states += 1
            self.wait_state_total += 1
            if transfer.wait_states > self.max_wait:
                self.checker.error(cycle, f"{transfer}: no pready after {self.max_wait} wait states")
                transfer.aborted = True
                transfer.done.set()
                self.current = None
                self.phase = "done"

    def drive(self, cycle):
        if self.phase == "setup":
            self.enable.set(1)
            self.phase = "access"
            return
        if self.phase == "access":
            return
        if self.queue and not (self.idle_probability and self.rng.random() < self.idle_probability):
            transfer = self.queue.popleft()
            self.current = transfer
            transfer.start_cycle = cycle
            self.sel.set(1)
            self.enable.set(0)
            self.write.set(int(transfer.write))
            self.addr.set(transfer.addr)
            self.wdata.set(transfer.data if transfer.write else self.rng.getrandbits(32))
            self.strb.set(transfer.strobe if transfer.write else 0)
            self.prot.set(self.rng.getrandbits(3))
            self.phase = "setup"
        else:
            self.sel.set(0)
            self.enable.set(0)
            self.phase = "idle"
