# =============================================================================
# jobslots.py : job slots shared with the make jobserver
# =============================================================================

import os
import re
import select
import stat
import threading

OWN = "own"
FREE = "free"


class JobSlots:
    """Job slots of the GNU make that started this process.

    Make gives every recipe one slot of its own. Each further job of a runner
    takes a token from the jobserver first and gives it back when it ends, so
    the runners and proofs of one make share the cores that its -j names.
    Without a jobserver in MAKEFLAGS (a runner started by hand, or make -j with
    no number) every slot is free and the runner's own job count is the limit.

    A job that waits for a token also takes the own slot as soon as another
    job gives it back. A wait that only read the jobserver would leave the own
    slot unused while every token is out, so with two cores one would idle.
    With a pipe jobserver that make leaves blocking, a job that loses a token
    to another process between the poll and the read waits in the read.
    """

    # Seconds between looks at the own slot while waiting for a token
    POLL = 0.2

    def __init__(self):
        self.lock = threading.Lock()
        self.own_taken = False
        self.fd = None
        self.write_fd = None
        match = re.search(r"--jobserver-auth=(\S+)", os.environ.get("MAKEFLAGS", ""))
        if not match:
            return
        auth = match.group(1)
        if auth.startswith("fifo:"):
            # Read and write on one descriptor, so the open never waits on a peer
            path = auth[len("fifo:"):]
            if os.path.exists(path) and stat.S_ISFIFO(os.stat(path).st_mode):
                # This descriptor is the runner's own, so it may be non-blocking
                self.fd = os.open(path, os.O_RDWR | os.O_NONBLOCK)
                self.write_fd = self.fd
        else:
            # A pipe is inherited only by recipes that make marks as recursive
            try:
                read_fd, write_fd = (int(fd) for fd in auth.split(","))
                os.fstat(read_fd)
                os.fstat(write_fd)
                self.fd, self.write_fd = read_fd, write_fd
            except (ValueError, OSError):
                self.fd = None

    @property
    def shared(self):
        return self.fd is not None

    def acquire(self):
        while True:
            with self.lock:
                if not self.own_taken:
                    self.own_taken = True
                    return OWN
            if self.fd is None:
                return FREE
            readable, _, _ = select.select([self.fd], [], [], self.POLL)
            if not readable:
                continue
            try:
                token = os.read(self.fd, 1)
            except BlockingIOError:
                # Another job took the token first
                continue
            if token:
                return token

    def release(self, slot):
        if slot == OWN:
            with self.lock:
                self.own_taken = False
        elif slot != FREE:
            os.write(self.write_fd, slot)


def usable_cores():
    """Cores that this process may run on, where the platform tells."""
    if hasattr(os, "sched_getaffinity"):
        return len(os.sched_getaffinity(0))
    return os.cpu_count() or 2
