"""Per-instance epochs and outstanding-access counters."""

from .constants import COUNT_MAX, ENCLAVES, EPOCH_MODULUS

OUTSTANDING_LIMIT = 255 - 20

# A bump into either half-way point waits for an empty previous counter, so
# that no outstanding tag is ever more than half the epoch range behind.
WAITING_EPOCHS = (0, EPOCH_MODULUS // 2)


class EpochCounters:
    """Epoch, current and previous counters of every enclave at one instance.

    capture() counts a translation given to the core under its tag (setting the
    sticky overflow past the counter's 8 bits), retire()
    takes one back, bump() moves to the next epoch. A bump into epoch 0 or 128
    is refused while the previous counter is not zero, and the caller retries
    it later, as the hardware waits.
    """

    def __init__(self):
        self.epoch = [0] * ENCLAVES
        self.current = [0] * ENCLAVES
        self.previous = [0] * ENCLAVES
        self.underflow = False
        self.overflow = False

    def capture(self, enclave, epoch):
        if epoch == self.epoch[enclave]:
            self.current[enclave] += 1
        else:
            self.previous[enclave] += 1
        if self.current[enclave] > COUNT_MAX or self.previous[enclave] > COUNT_MAX:
            self.overflow = True

    def retire(self, enclave, epoch):
        """Take back one token; False (and the sticky underflow) when its counter is zero."""
        counter = self.current if epoch == self.epoch[enclave] else self.previous
        if counter[enclave] == 0:
            self.underflow = True
            return False
        counter[enclave] -= 1
        return True

    def can_bump(self, enclave):
        following = (self.epoch[enclave] + 1) % EPOCH_MODULUS
        return following not in WAITING_EPOCHS or self.previous[enclave] == 0

    def bump(self, enclave):
        if not self.can_bump(enclave):
            return False
        self.epoch[enclave] = (self.epoch[enclave] + 1) % EPOCH_MODULUS
        self.previous[enclave] += self.current[enclave]
        self.current[enclave] = 0
        return True

    def total(self):
        return sum(self.current) + sum(self.previous)

    def accepting(self):
        return self.total() < OUTSTANDING_LIMIT

    def readback(self, enclave):
        """EPOCH_VALUE as the monitor reads it: [7:0] epoch, [15:8] current, [23:16] previous."""
        return self.epoch[enclave] | self.current[enclave] << 8 | self.previous[enclave] << 16

    def previous_zero(self, enclave):
        return self.previous[enclave] == 0
