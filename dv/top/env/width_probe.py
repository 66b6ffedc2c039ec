"""Width rounds of the fitter seen through the hierarchy"""


class WidthRoundProbe:
    """Runs of u_fitter.width_q, which counts the width round (1 or 2) and is 0 otherwise.

    No port or register shows the width rounds, so the probe reads the
    fitter's own counter. It runs as an agent of the cycle loop and keeps
    every run as [round, first cycle, last cycle], the cycles being those
    whose edge sampled the round."""

    INSTANCE = "u_fitter"
    SIGNAL = "width_q"

    def __init__(self, tb):
        self.tb = tb
        fitter = getattr(tb.dut, self.INSTANCE, None)
        self.handle = None if fitter is None else getattr(fitter, self.SIGNAL, None)
        if self.handle is None:
            raise AssertionError(f"{self.INSTANCE}.{self.SIGNAL} not found in the hierarchy of "
                                 f"{tb.dut._name}, so the width rounds cannot be observed")
        self.runs = []
        self.unknown = 0
        tb.agents = tb.agents + (self,)

    def idle(self):
        pass

    def drive(self, cycle):
        pass

    def read(self):
        """width_q now, or None while it has unknown bits."""
        value = self.handle.value
        return int(value) if value.is_resolvable else None

    def sample(self, cycle, in_reset):
        if in_reset:
            return
        value = self.read()
        if value is None:
            self.unknown += 1
            self.tb.checker.error(cycle, f"{self.INSTANCE}.{self.SIGNAL} has unknown bits out of reset")
            return
        if value == 0:
            return

        # Extend the open run or start a new one
        last = self.runs[-1] if self.runs else None
        if last is not None and last[0] == value and last[2] == cycle - 1:
            last[2] = cycle
        else:
            self.runs.append([value, cycle, cycle])

    def runs_after(self, cycle, width_round):
        """Runs of width_round that started after cycle."""
        return [run for run in self.runs if run[0] == width_round and run[1] > cycle]

    def running(self, width_round, cycle):
        """Cycles into the run of width_round that holds cycle, or None."""
        if not self.runs:
            return None
        last = self.runs[-1]
        if last[0] != width_round or last[2] != cycle:
            return None
        return cycle - last[1] + 1
