"""Round robin order of SQE fetches"""

SQE_BYTES = 64
PAGE = 4096
MAX_FETCH = 8
IO_QUEUES = range(1, 129)


class RoundRobinModel:
    """Fetch picks of plain round robin over the I/O queues in queue number order.

    Each pick reads the SQEs from the queue's fetch pointer up to its tail,
    cut at eight, at the arbitration burst, at the end of the ring and at
    the end of the 4 KiB page. Tag credits and CQ grants are assumed ample.
    """

    def __init__(self):
        self.depth = {}
        self.fetch = {}
        self.tail = {}
        self.last = None

    def add_queue(self, qid, depth):
        self.depth[qid] = depth
        self.fetch[qid] = 0
        self.tail[qid] = 0

    def ring(self, qid, tail):
        self.tail[qid] = tail

    def has_work(self, qid):
        return qid in self.depth and self.fetch[qid] != self.tail[qid]

    def next_queue(self, ready=None):
        """Queue picked next among those with work (or among ready ones), in order after the last pick."""
        ready = [q for q in IO_QUEUES if self.has_work(q) and (ready is None or q in ready)]
        if not ready:
            return None
        if self.last is None:
            return ready[0]
        return next((q for q in ready if q > self.last), ready[0])

    def size(self, qid, burst=7):
        fetch, tail, depth = self.fetch[qid], self.tail[qid], self.depth[qid]
        to_tail = tail - fetch if tail > fetch else depth - fetch
        to_page = (PAGE - (SQE_BYTES * fetch) % PAGE) // SQE_BYTES
        limit = MAX_FETCH if burst >= 3 else 1 << burst
        return min(limit, to_tail, to_page)

    def take(self, qid, burst=7):
        """Apply one pick of a queue: (queue, first entry, count)."""
        count = self.size(qid, burst)
        first = self.fetch[qid]
        self.fetch[qid] = (first + count) % self.depth[qid]
        self.last = qid
        return qid, first, count

    def drain(self, burst=7):
        """Every pick until no queue has work, in order."""
        picks = []
        while True:
            qid = self.next_queue()
            if qid is None:
                return picks
            picks.append(self.take(qid, burst))
