# Job slots shared with make

import os
import re
import threading


class JobSlots:
    """Slots for the jobs of one runner.

    The first job runs on the slot that make gave the runner itself. Every further
    job takes a token from make's job server and gives it back when it ends, so
    that every runner of one make call shares the same cores. Without a job server,
    as when a runner is started by hand, the runner keeps a fixed number of jobs.
    The limit caps the jobs in both cases.
    """

    def __init__(self, limit):
        self.limit = max(1, limit)
        self.lock = threading.Lock()
        self.running = 0
        self.tokens = []
        self.fifo = None
        match = re.search(r"--jobserver-auth=fifo:(\S+)", os.environ.get("MAKEFLAGS", ""))
        if match:
            try:
                self.fifo = os.open(match.group(1), os.O_RDWR | os.O_NONBLOCK)
            except OSError:
                self.fifo = None

    @property
    def shared(self):
        return self.fifo is not None

    def describe(self):
        if self.shared:
            return f"up to {self.limit} jobs on the job server's tokens"
        return f"{self.limit} jobs"

    def take(self):
        """Take a slot without waiting and return whether one was free."""
        with self.lock:
            if self.running == 0:
                self.running = 1
                return True
            if self.running >= self.limit:
                return False
            if self.shared:
                try:
                    token = os.read(self.fifo, 1)
                except BlockingIOError:
                    return False
                if not token:
                    return False
                self.tokens.append(token)
            self.running += 1
            return True

    def give(self):
        """Give back the slot of a job that ended. While other jobs run, one of
        their tokens goes back, as the runner's own slot is then theirs."""
        with self.lock:
            self.running -= 1
            if self.tokens:
                os.write(self.fifo, self.tokens.pop())


def free_memory_gb():
    """Memory that the machine can give without swapping, in GB."""
    with open("/proc/meminfo") as info:
        for line in info:
            if line.startswith("MemAvailable:"):
                return int(line.split()[1]) / 1048576
    return 0.0
