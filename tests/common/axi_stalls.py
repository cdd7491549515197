"""Ready stalls on the AXI write channels of a bench's AxiRamWrite (self.ram),
from pause generators; random stalls draw from the bench's self.rng."""


def stall_gen(rng, prob):
    while True:
        yield rng.random() < prob


def stalls(self, aw=None, w=None, b=None):
    for channel, gen in ((self.ram.aw_channel, aw), (self.ram.w_channel, w),
                         (self.ram.b_channel, b)):
        channel.set_pause_generator(gen)
        # Removing a generator leaves its last value; an idle channel must not stay paused.
        if gen is None:
            channel.pause = False


def random_stalls(self, aw=0.3, w=0.3, b=0.3):
    self.stalls(stall_gen(self.rng, aw), stall_gen(self.rng, w), stall_gen(self.rng, b))
