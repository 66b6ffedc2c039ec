"""Calibration read memory for the ingest testbench"""

import random
from collections import deque

OKAY = 0


class ReadMemory:
    """Answers read bursts in order after a random latency, as an IngestEnv
    hook, and can send beats that no accepted burst owes."""

    def __init__(self, dut, seed, memory, latency=(0, 12), arready_p=0.5):
        self.dut = dut
        self.rng = random.Random(seed)
        self.memory = memory
        self.latency = latency
        self.arready_p = arready_p
        self.stray_waiting_p = 0.0
        self.stray_idle_p = 0.0
        self.bursts = deque()
        self.held = None
        self.stray_waiting = 0
        self.stray_idle = 0
        self.bursts_accepted = 0

    def __call__(self, env):
        dut = self.dut
        arvalid = int(dut.m_axi_arvalid.value)
        rready = int(dut.m_axi_rready.value)
        arready = int(self.rng.random() < self.arready_p)

        # Pick the beat for this edge, keeping one that was not taken
        beat = self.held
        if beat is None:
            beat = self._next_beat(env.cycle, arvalid, rready)

        # Accept the address after the beat was picked, so that no burst is
        # answered at the edge that accepts it
        if arvalid and arready:
            addr = int(dut.m_axi_araddr.value)
            length = int(dut.m_axi_arlen.value) + 1
            ready = env.cycle + 1 + self.rng.randint(*self.latency)
            self.bursts.append({"addr": addr, "left": length, "ready": ready})
            self.bursts_accepted += 1
        dut.m_axi_arready.value = arready

        # Drive the beat, and retire it if rready takes it at this edge
        if beat is None:
            dut.m_axi_rvalid.value = 0
            return
        data, last, owed = beat
        dut.m_axi_rvalid.value = 1
        dut.m_axi_rdata.value = data
        dut.m_axi_rresp.value = OKAY
        dut.m_axi_rlast.value = last
        if not rready:
            self.held = beat
            return
        self.held = None
        if owed:
            burst = self.bursts[0]
            burst["addr"] += 8
            burst["left"] -= 1
            if not burst["left"]:
                self.bursts.popleft()

    def _next_beat(self, cycle, arvalid, rready):
        if self.bursts:
            burst = self.bursts[0]
            if burst["ready"] > cycle:
                return None
            return (self.memory.read_word(burst["addr"]), int(burst["left"] == 1), True)

        # No accepted burst owes a beat: send a stray one now and then, only
        # while rready is high, so that it cannot wait until a burst owes one
        stray_p = self.stray_waiting_p if arvalid else self.stray_idle_p
        if not rready or self.rng.random() >= stray_p:
            return None
        if arvalid:
            self.stray_waiting += 1
        else:
            self.stray_idle += 1
        return (self.rng.getrandbits(64), self.rng.getrandbits(1), False)

    def idle(self):
        return not self.bursts and self.held is None
