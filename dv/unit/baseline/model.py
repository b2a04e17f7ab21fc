"""Reference of the baseline arithmetic, one channel at a time, in sample order."""

WINDOW_BLOCKS = 8
FRACTION_BITS = 4
INDEX_MODULUS = 256
SAMPLE_MIN = -(1 << 15)
SAMPLE_MAX = (1 << 15) - 1


def ceil_div(value, divisor):
    return -(-value // divisor)


def reacquire_delay(gate_latency):
    """Samples from a forced close to the first sample that reads as unsettled.

    The gate of sample c arrives gate_latency cycles after its baseline output, which
    leaves two cycles after its input; samples entering after that cycle are unsettled.
    """
    return ceil_div(3 + gate_latency, 4)


class Block:
    """Positions in the channel's sample order, which a load does not move."""

    def __init__(self, start, shift, slew, x, usable):
        self.start = start
        self.shift = shift
        self.slew = slew
        self.total = x
        self.clean = usable
        self.gated = False
        self.holdoff = False
        self.discarded = False

    @property
    def last(self):
        return self.start + (1 << self.shift) - 1


class Channel:
    """Baseline of one channel as the specification states it.

    Decisions and clears are taken in sample order. Their results reach the samples at
    block starts: a block's result from the first block start 2^B + 1 samples or more
    after its last sample, a forced close's unsettling from reacquire_delay samples after
    it, a restart at once.
    """

    def __init__(self, shift, slew, gate_latency, counts):
        self.counts = counts
        self.shift = shift
        self.slew = slew
        self.reacquire_delay = reacquire_delay(gate_latency)
        self.window = []
        self.level = 0
        self.recovery = False
        self.settled = False
        self.level_used = 0
        self.settled_used = False
        self.held = False
        self.holdoff_last = False
        self.block = None
        # (visible from sample, rounded level, settled), in the order they happened
        self.events = [(0, 0, False)]
        self.unsettle_at = set()
        self.stats = {"accepted": 0, "completed": 0, "slewed": 0, "cleared": 0, "restarted": 0,
                      "loads": 0, "cut": 0}

    @staticmethod
    def rounded(level):
        return (level + (1 << (FRACTION_BITS - 1))) >> FRACTION_BITS

    def visible(self, index):
        for start, level, settled in reversed(self.events):
            if start <= index:
                return level, settled
        raise AssertionError("no visible state")

    def block_start(self, position, number):
        """Position of the number-th block start from position on, by the sample count."""
        mask = (1 << self.shift) - 1
        while position < len(self.counts):
            if self.counts[position] & mask == 0:
                number -= 1
                if number == 0:
                    break
            position += 1
        return position

    def restart(self, index, shift, slew):
        self.shift = shift
        self.slew = slew
        self.block = None
        self.window = []
        self.settled = False
        self.settled_used = False
        self.held = True
        self.stats["restarted"] += 1
        self.events.append((index, self.rounded(self.level), False))

    def clear(self, index):
        self.stats["cleared"] += 1
        self.window = []
        self.settled = False
        self.events.append((index + self.reacquire_delay, self.rounded(self.level), False))
        self.unsettle_at.add(index + self.reacquire_delay)

    def decide(self, block):
        filling = len(self.window) < WINDOW_BLOCKS
        usable = block.clean and not block.discarded
        accept = usable and (not block.holdoff if filling else not block.gated)
        if accept:
            self.stats["accepted"] += 1
            self.window.append(block.total)
            if len(self.window) > WINDOW_BLOCKS:
                self.window.pop(0)
            target = sum(self.window) >> (block.shift - 1)
            assert -(1 << 19) <= target < (1 << 19), target
            if filling:
                if len(self.window) == WINDOW_BLOCKS:
                    self.level = target
                    self.recovery = False
                    self.settled = True
                    self.stats["completed"] += 1
            else:
                step = target - self.level
                if self.recovery and step > block.slew:
                    self.level += block.slew
                    self.stats["slewed"] += 1
                elif self.recovery and step < -block.slew:
                    self.level -= block.slew
                    self.stats["slewed"] += 1
                else:
                    self.level = target
                    self.recovery = False
        visible_from = self.block_start(block.last + (1 << block.shift) + 1, 1)
        self.events.append((visible_from, self.rounded(self.level), self.settled))

    def step(self, index, sample):
        """One sample; returns (y, settled, baseline) as the block shows them."""
        if sample["restart"]:
            self.restart(index, sample["shift"], sample["slew"])
        if index in self.unsettle_at:
            self.settled_used = False

        # Level switch at block starts
        count = self.counts[index]
        load = index > 0 and count != (self.counts[index - 1] + 1) % INDEX_MODULUS
        if load:
            self.stats["loads"] += 1
        mask = (1 << self.shift) - 1
        first = (count & mask) == 0
        if first:
            level, settled = self.visible(index)
            if not self.held or settled:
                self.level_used = level
                self.settled_used = settled
                if settled:
                    self.held = False

        x = sample["x"]
        y = min(max(x - self.level_used, SAMPLE_MIN), SAMPLE_MAX)
        result = (y, self.settled_used, self.level_used)

        # Block sums
        usable = sample["valid"] and not sample["saturated"]
        if first:
            if self.block is not None and index <= self.block.last:
                self.stats["cut"] += 1
            if sample["valid"]:
                self.block = Block(index, self.shift, self.slew, x, usable)
            else:
                self.block = None
        elif self.block is not None and index <= self.block.last:
            if load:
                self.block = None
                self.stats["cut"] += 1
            elif sample["valid"]:
                self.block.total += x
                self.block.clean = self.block.clean and usable
            else:
                self.block.clean = False

        # Gate, in sample order
        if sample["gate_sent"]:
            if sample["reacquire"]:
                if self.block is not None and self.block.start <= index <= self.block.last:
                    self.block.discarded = True
                self.clear(index)
            if self.block is not None and self.block.start <= index <= self.block.last:
                self.block.gated = self.block.gated or sample["gate"]
                self.block.holdoff = self.block.holdoff or sample["holdoff"]
                if index == self.block.last:
                    self.decide(self.block)
                    self.block = None
            holdoff_end = self.holdoff_last and not sample["holdoff"]
            if holdoff_end:
                self.recovery = True
            self.holdoff_last = sample["holdoff"]
        return result


def run(samples, counts, shifts, slews, gate_latency):
    """samples[slot][index] are dicts and counts[slot][index] the sample counts; returns
    results[slot][index] and the event counts."""
    results = []
    stats = {}
    for slot, channel_samples in enumerate(samples):
        channel = Channel(shifts[slot], slews[slot], gate_latency, counts[slot])
        results.append([channel.step(index, sample) for index, sample in enumerate(channel_samples)])
        for name, count in channel.stats.items():
            stats[name] = stats.get(name, 0) + count
    return results, stats
