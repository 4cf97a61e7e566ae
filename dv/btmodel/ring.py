class RingModel:
    """RING_HEAD, head write-back, completion interrupts and ABORT lookup of one ring across its enable periods.

    A job belongs to the period in which it was fetched. Only jobs of the current period move the
    head, are written back, count towards the interrupt and can be named by an ABORT, and they
    complete in ring order. signals holds, for each setting of the ring's completion bit, the head
    that the completion which reached IRQ_COUNT left.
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
        self.live = []

    def enable(self):
        self.period += 1
        self.head = 0
        self.halted = False
        self.pending = 0

    def fetch(self, index):
        """The job fetched at a ring index, as a token for complete() and abort()."""
        job = (self.period, index)
        self.live.append(job)
        return job

    def complete(self, job):
        if job in self.live:
            self.live.remove(job)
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

    def abort(self, index):
        """The job that an ABORT of this ring and index finds, or None.

        Only a job fetched since the last enable is named, so a job of an earlier period with the
        same index is never found. A job counts as complete from the issue of its header write,
        so complete() it by then for an ABORT that follows.
        """
        return next((job for job in self.live if job == (self.period, index)), None)

    def write_error(self):
        """An error response on an output, status or head write of a job of any period halts the ring."""
        self.halted = True
