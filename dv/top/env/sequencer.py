"""Pulse sequencer's picture of the crystal, rebuilt from result-stream events alone"""

KIND_ORDER_ACQUIRED, KIND_REORDER, KIND_ION_LOST, KIND_ORDER_REPORT = 1, 2, 3, 5
SWAP, DOUBLE_SWAP, ROTATE_LEFT, ROTATE_RIGHT, LOSS, EXCHANGE, DOUBLE_EXCHANGE = range(1, 8)


class Sequencer:
    """Keeps the confirmed species of every site as (confirmed, species).

    It starts from the order it loaded, applies each reorder event and
    replaces the whole order with every complete order-report series. A
    message that stands for several reorders, or a double exchange, leaves
    the order unknown until the series that follows it. problems lists what
    it could not follow."""

    def __init__(self, order):
        self.order = [(1, species) for species in order]
        self.unknown = None
        self.series = []
        self.problems = []
        self.applied = []

    def take(self, event):
        kind = event >> 60
        merged = (event >> 56) & 0xF
        payload = (event >> 32) & 0xFFFFFF
        frame = event & 0xFFFFFFFF
        if kind == KIND_REORDER:
            code = payload >> 21 & 7
            a, b, c = payload >> 15 & 63, payload >> 9 & 63, payload >> 3 & 63
            if merged > 1:
                self.unknown = f"reorder of frame {frame} stands for {merged} reorders"
            elif code == DOUBLE_EXCHANGE:
                self.unknown = f"double exchange of frame {frame} needs its report"
            else:
                self.apply(code, a, b, c)
            self.applied.append((frame, code, a, b, c, merged))
        elif kind == KIND_ORDER_REPORT:
            number = payload >> 18 & 0xF
            if number == 0:
                self.series = []
            self.series.append(payload)
            if payload >> 22 & 1:
                self.replace(self.series)
        elif kind == KIND_ION_LOST:
            site = payload & 0x3F
            if site < len(self.order):
                del self.order[site]

    def apply(self, code, a, b, c):
        order = self.order
        if max(a, b, c) >= len(order) + 2:
            self.problems.append(f"reorder {code} at {a}, {b}, {c} past {len(order)} sites")
            return
        if code in (SWAP, DOUBLE_SWAP):
            order[a], order[a + 1] = order[a + 1], order[a]
            if code == DOUBLE_SWAP:
                order[b], order[b + 1] = order[b + 1], order[b]
        elif code == ROTATE_LEFT:
            order[a], order[a + 1], order[a + 2] = order[a + 1], order[a + 2], order[a]
        elif code == ROTATE_RIGHT:
            order[a], order[a + 1], order[a + 2] = order[a + 2], order[a], order[a + 1]
        elif code == LOSS:
            order[a:] = order[a + 1:] + [(0, 0)]
        elif code == EXCHANGE:
            order[a], order[b] = order[b], order[a]
        else:
            self.problems.append(f"unknown reorder kind {code}")

    def replace(self, payloads):
        order = []
        for payload in payloads:
            for j in range(6):
                order.append(((payload >> (3 * j + 2)) & 1, (payload >> (3 * j)) & 3))
        # Reports carry six sites each, so trim to the sites the sequencer holds
        self.order = order[:len(self.order)]
        self.unknown = None

    def species(self, sites):
        """Confirmed species of the first sites, None where unconfirmed."""
        padded = self.order + [(0, 0)] * sites
        return [species if confirmed else None for confirmed, species in padded[:sites]]

    def finish(self):
        if self.unknown:
            self.problems.append(f"order unknown at the end: {self.unknown}")
        return self.problems
