"""RREADY and BREADY patterns for the cocotbext-axi sinks."""

import random


class Backpressure:
    """RREADY and BREADY low for random stretches, a few of them hundreds of cycles long, with spells of
    READY toggling every cycle and of READY high one cycle in four between them."""

    def __init__(self, seed, busy=0.08, short=(1, 12), long=(150, 900), long_share=0.03):
        self.busy = busy
        self.short = short
        self.long = long
        self.long_share = long_share
        self.hold = False
        self.low_cycles = 0
        self.longest = 0
        self.seed = seed

    def low(self):
        self.low_cycles += 1
        return True

    def pattern(self, rng):
        mode, left = "stretches", rng.randint(300, 600)
        while True:
            if self.hold:
                yield self.low()
                continue
            if left <= 0:
                mode = rng.choice(("stretches", "stretches", "stretches", "toggle", "sparse"))
                left = rng.randint(300, 600)
            if mode == "toggle":
                left -= 1
                yield self.low() if left % 2 else False
            elif mode == "sparse":
                left -= 1
                yield self.low() if left % 4 else False
            elif rng.random() < self.busy:
                stretch = rng.randint(*self.long) if rng.random() < self.long_share else rng.randint(*self.short)
                self.longest = max(self.longest, stretch)
                left -= stretch
                for _ in range(stretch):
                    yield self.low()
            else:
                left -= 1
                yield False

    def attach(self, axi):
        axi.r.set_pause_generator(self.pattern(random.Random(self.seed)))
        axi.b.set_pause_generator(self.pattern(random.Random(self.seed + 1)))
