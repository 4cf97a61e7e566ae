class RingModel:
    """RING_HEAD, the head write-back and the completion interrupts of one ring across its enable periods.

    A job belongs to the period in which it was fetched. Only jobs of the current period move the
    head, are written back and count towards the interrupt, and they complete in ring order.
    signals holds, for each setting of the ring's completion bit, the head that the completion
    which reached IRQ_COUNT left.
    """

    def __init__(self, size, write_back=True, irq_count=1):
        self.size = size
        self.write_back = write_back
        self.irq_count = irq_count
        self.period = 0
        self.head = 0
        self.halted = False
        self.head_writes = []
        self.pending = 0
        self.signals = []

    def enable(self):
        self.period += 1
        self.head = 0
        self.halted = False
        self.pending = 0

    def fetch(self, index):
        """The job fetched at a ring index, as a token for complete()."""
        return self.period, index

    def complete(self, job):
        period, index = job
        if period != self.period:
            return False
        self.head = (index + 1) % self.size
        if self.write_back:
            self.head_writes.append(self.head)
        self.pending += 1
        if self.pending >= max(1, self.irq_count):
            self.signals.append(self.head)
            self.pending = 0
        return True

    def write_error(self):
        """An error response on an output, status or head write of a job of any period halts the ring."""
        self.halted = True
