"""Signal access shared by the agents"""


class Port:
    """Cached writes and tolerant reads on one DUT signal."""

    def __init__(self, dut, name):
        self.name = name
        self.handle = getattr(dut, name)
        self.last = None

    def set(self, value):
        if value != self.last:
            self.handle.value = value
            self.last = value

    def get(self):
        value = self.handle.value
        if not value.is_resolvable:
            return None
        return int(value)

    def force_set(self, value):
        self.handle.value = value
        self.last = value


class Checker:
    """Collects protocol errors with their cycle, so a test reports them all."""

    def __init__(self, log, limit=50):
        self.log = log
        self.limit = limit
        self.errors = []

    def error(self, cycle, message):
        self.errors.append((cycle, message))
        if len(self.errors) <= self.limit:
            self.log.error("cycle %d: %s", cycle, message)

    def expect(self, condition, cycle, message):
        if not condition:
            self.error(cycle, message)
        return condition
