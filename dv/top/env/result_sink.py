"""Result stream sink"""

import random

from .signals import Port


class ResultSink:
    """Takes events from m_axis_res with random or long backpressure.

    ready_probability sets the random ready rate. hold() keeps tready low
    until release(), and long_hold gives random holds of hold_cycles."""

    def __init__(self, dut, seed, checker, ready_probability=1.0):
        self.rng = random.Random(seed)
        self.checker = checker
        self.ready_probability = ready_probability
        self.long_hold = None
        self.held = False
        self.hold_left = 0
        self.valid = Port(dut, "m_axis_res_tvalid")
        self.tready = Port(dut, "m_axis_res_tready")
        self.data = Port(dut, "m_axis_res_tdata")
        self.last = Port(dut, "m_axis_res_tlast")
        self.ready = 0
        self.offered = None
        self.events = []
        self.cycles = []
        self.valid_cycles = 0

    def hold(self):
        self.held = True

    def release(self):
        self.held = False

    def reset_state(self):
        self.offered = None

    def sample(self, cycle, in_reset):
        if in_reset:
            self.offered = None
            return
        valid = self.valid.get()
        if valid == 1:
            self.valid_cycles += 1
            data = self.data.get()
            self.checker.expect(self.last.get() == 1, cycle, "m_axis_res_tlast low with tvalid")
            if self.offered is not None:
                self.checker.expect(data == self.offered, cycle,
                                    f"result tdata changed while held: {self.offered:#x} -> {data}")
            if self.ready:
                self.events.append(data)
                self.cycles.append(cycle)
                self.offered = None
            else:
                self.offered = data
        else:
            self.checker.expect(self.offered is None, cycle, "m_axis_res_tvalid dropped before tready")
            self.offered = None

    def drive(self, cycle):
        if self.held:
            ready = 0
        elif self.hold_left:
            self.hold_left -= 1
            ready = 0
        elif self.long_hold is not None and self.rng.random() < self.long_hold[0]:
            self.hold_left = self.rng.randint(*self.long_hold[1])
            ready = 0
        else:
            ready = int(self.rng.random() < self.ready_probability)
        self.ready = ready
        self.tready.set(ready)
