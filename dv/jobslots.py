"""Job slots for a pool of worker threads that runs under make -j."""

import os
import select
import threading


class JobSlots:
    """Under make -j with a job server (GNU make's named pipe), the process holds one slot of its own and takes a
    token of the server for every further job that runs at once, so that its jobs share the machine with make's
    other jobs. Without a job server every job runs at once, up to the pool's size."""

    def __init__(self):
        self.fifo = None
        for word in os.environ.get("MAKEFLAGS", "").split():
            if word.startswith("--jobserver-auth=fifo:"):
                self.fifo = os.open(word.split(":", 1)[1], os.O_RDWR | os.O_NONBLOCK)
        self.own = threading.Lock()

    @property
    def shared(self):
        return self.fifo is not None

    def take(self):
        if self.fifo is None:
            return None
        while True:
            if self.own.acquire(blocking=False):
                return b""
            # wake now and then to see whether the own slot came free
            readable, _, _ = select.select([self.fifo], [], [], 1.0)
            if readable:
                try:
                    token = os.read(self.fifo, 1)
                except BlockingIOError:
                    continue
                if token:
                    return token

    def give(self, token):
        if token == b"":
            self.own.release()
        elif token is not None:
            os.write(self.fifo, token)
