"""Tentative decision trellis model"""

from .itr import ERR_W, Y_W, sat_int, to_signed

DELAY = 14
LANES = 4
STATES = 4
BRANCHES = 8
METRIC_W = 15
METRIC_MOD = 1 << METRIC_W
METRIC_HALF = 1 << (METRIC_W - 1)
METRIC_OFFSET = 16384
CHANNEL_SHIFT = 6
AIDED_PENALTY = 2048
TABLE_DELAY = 2


def level_table(nominal):
    """Level of every branch index b = b0 + 2*b1 + 4*b2 for the target (h0, h1, h2)."""
    h0, h1, h2 = (to_signed(int(h), 8) for h in nominal)
    table = []
    for b in range(BRANCHES):
        a0, a1, a2 = (2 * ((b >> i) & 1) - 1 for i in range(3))
        table.append(sat_int(h0 * a0 + h1 * a1 + h2 * a2, Y_W))
    return table


def smaller(first, second):
    """First metric below the second by wrapped difference."""
    return 1 <= (second - first) % METRIC_MOD < METRIC_HALF


class Trellis:
    """One reader's four-state trellis, stepped one clock per call."""

    def __init__(self, delay=DELAY):
        self.delay = delay
        self.mask = (1 << delay) - 1
        self.metrics = [0] * STATES
        self.paths = [0] * STATES
        self.tables = [[0] * BRANCHES for _ in range(TABLE_DELAY)]
        self.registered = []
        self.previous_count = 0
        self.entered = []
        self.sent = (0, 0)

    def best_state(self):
        best = 0
        for s in range(1, STATES):
            if smaller(self.metrics[s], self.metrics[best]):
                best = s
        return best

    def clock(self, count, y, erase, aided, known, side, tracked, nominal):
        """Take one clock's bits and return the outputs registered at its end.

        y, erase, aided, known and side hold one entry per lane; lanes at or
        above count are ignored.
        """
        levels = self.tables[0]
        energies = [level * level for level in levels]

        # Send the bits DELAY behind the input from the best state's register exchange
        total = len(self.entered)
        best = self.paths[self.best_state()]
        out = dict(count=count, y=[0] * LANES, dec=[0] * LANES, erase=[False] * LANES, side=[0] * LANES,
                   valid_err=[False] * LANES, err=[0] * LANES, level=[0] * LANES)
        d1, d2 = self.sent
        for k in range(count):
            number = total - self.delay + k
            dec = 0
            if number >= 0:
                dec = (best >> (self.delay - 1 - k - self.previous_count)) & 1
                bit = self.entered[number]
                level = levels[dec + 2 * d1 + 4 * d2]
                out["y"][k] = bit["y"]
                out["dec"][k] = dec
                out["erase"][k] = bit["erase"]
                out["side"][k] = bit["side"]
                out["valid_err"][k] = bit["tracked"] and not bit["erase"]
                out["level"][k] = level
                out["err"][k] = sat_int(bit["y"] - level, ERR_W)
            d1, d2 = dec, d1
        self.sent = (d1, d2)

        # Add, compare and select the bits registered in the clock before, in lane order
        for metrics in self.registered:
            new_metrics = [0] * STATES
            new_paths = [0] * STATES
            for s in range(STATES):
                candidates = []
                for x in (0, 1):
                    predecessor = (s >> 1) + 2 * x
                    candidates.append(((self.metrics[predecessor] + metrics[s + 4 * x]) % METRIC_MOD, predecessor))
                difference = (candidates[0][0] - candidates[1][0]) % METRIC_MOD
                choice = 1 if 1 <= difference < METRIC_HALF else 0
                new_metrics[s] = candidates[choice][0]
                new_paths[s] = ((self.paths[candidates[choice][1]] << 1) | (s & 1)) & self.mask
            self.metrics = new_metrics
            self.paths = new_paths

        # Form this clock's branch metrics and keep its bits for the output
        self.registered = []
        for k in range(count):
            value = int(y[k])
            branch = []
            for b in range(BRANCHES):
                channel = 0 if erase[k] else (energies[b] - 2 * value * levels[b] + METRIC_OFFSET) >> CHANNEL_SHIFT
                if aided[k] and (b & 1) != int(known[k]):
                    channel += AIDED_PENALTY
                branch.append(channel)
            self.registered.append(branch)
            self.entered.append(dict(y=value, erase=bool(erase[k]), side=side[k], tracked=bool(tracked)))
        self.previous_count = count

        # Load the level tables two clocks behind nominal
        self.tables = self.tables[1:] + [level_table(nominal)]
        return out
