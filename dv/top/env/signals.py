"""Signal access shared by the agents"""

import re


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


def message_kind(message):
    """A message with its numbers blanked, to group repeats of one failure."""
    return re.sub(r"0x[0-9a-fA-F]+|[0-9.]+", "#", message)


class Checker:
    """Collects protocol errors with their cycle, so a test reports them all.

    Past the limit, only the first message of each kind is logged."""

    def __init__(self, log, limit=50):
        self.log = log
        self.limit = limit
        self.errors = []
        self.kinds = set()

    def error(self, cycle, message):
        self.errors.append((cycle, message))
        kind = message_kind(message)
        if len(self.errors) <= self.limit or kind not in self.kinds:
            self.log.error("cycle %d: %s", cycle, message)
        self.kinds.add(kind)

    def first_of_each_kind(self, count):
        """Up to count errors, the first of each kind of message."""
        shown = []
        kinds = set()
        for cycle, message in self.errors:
            kind = message_kind(message)
            if kind not in kinds:
                kinds.add(kind)
                shown.append((cycle, message))
        return shown[:count]

    def expect(self, condition, cycle, message):
        if not condition:
            self.error(cycle, message)
        return condition
