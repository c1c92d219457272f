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

    Make gives every recipe one slot of its own. Each further slot of a runner
    is a token taken from the jobserver and given back when its job ends, so
    the runners and proofs of one make share the cores that its -j names. A
    job may take several slots, as a build that compiles on four cores does.
    Without a jobserver (a runner started by hand, or make -j with no number)
    every slot is free. In both cases this process holds at most limit slots
    at once, and never more than the -j count of make where it names one.

    A job that waits for a token also takes the own slot as soon as another
    job gives it back. A wait that only read the jobserver would leave the own
    slot unused while every token is out, so with two cores one would idle.
    With a pipe jobserver that make leaves blocking, a job that loses a token
    to another process between the poll and the read waits in the read.
    """

    # Seconds between looks at the own slot while waiting for a token
    POLL = 0.2

    def __init__(self, limit=None):
        self.lock = threading.Condition()
        self.own_taken = False
        self.held = 0
        self.fd = None
        self.write_fd = None
        flags = os.environ.get("MAKEFLAGS", "")
        match = re.search(r"--jobserver-auth=(\S+)", flags)
        if match:
            self.open(match.group(1))

        # The -j count of make, which passes it beside the jobserver
        count = re.search(r"(?:^|\s)-j(\d+)(?=\s|$)", flags)
        self.size = int(count.group(1)) if count else None
        if self.size is not None:
            limit = min(limit, self.size) if limit else self.size
        self.limit = limit

    def open(self, auth):
        if auth.startswith("fifo:"):
            # Read and write on one descriptor, so the open never waits on a peer
            path = auth[len("fifo:"):]
            if os.path.exists(path) and stat.S_ISFIFO(os.stat(path).st_mode):
                # This descriptor is the runner's own, so it may be non-blocking
                self.fd = os.open(path, os.O_RDWR | os.O_NONBLOCK)
                self.write_fd = self.fd
            return

        # A pipe is inherited only by recipes that make marks as recursive.
        # Elsewhere its numbers may name files that this process opened since.
        try:
            read_fd, write_fd = (int(fd) for fd in auth.split(","))
            if all(stat.S_ISFIFO(os.fstat(fd).st_mode) for fd in (read_fd, write_fd)):
                self.fd, self.write_fd = read_fd, write_fd
        except (ValueError, OSError):
            self.fd = None

    @property
    def shared(self):
        return self.fd is not None

    def take(self, wait):
        """One slot, or None when none comes within wait seconds."""
        with self.lock:
            if self.limit is not None and self.held >= self.limit:
                self.lock.wait(wait)
                if self.held >= self.limit:
                    return None
            self.held += 1
            if not self.own_taken:
                self.own_taken = True
                return OWN
            if self.fd is None:
                return FREE

        # The count above already holds a place for the token
        token = b""
        readable, _, _ = select.select([self.fd], [], [], wait)
        if readable:
            try:
                token = os.read(self.fd, 1)
            except BlockingIOError:
                # Another process took the token first
                pass
        if token:
            return token
        with self.lock:
            self.held -= 1
            self.lock.notify_all()
        return None

    def acquire(self, count=1):
        """count slots, waiting as long as it takes. The result is passed to release."""
        slots = []
        while len(slots) < count:
            slot = self.take(self.POLL)
            if slot is not None:
                slots.append(slot)
        return slots

    def release(self, slots):
        for slot in slots:
            if slot not in (OWN, FREE):
                os.write(self.write_fd, slot)
            with self.lock:
                if slot == OWN:
                    self.own_taken = False
                self.held -= 1
                self.lock.notify_all()


def usable_cores():
    """Cores that this process may run on, where the platform tells."""
    if hasattr(os, "sched_getaffinity"):
        return len(os.sched_getaffinity(0))
    return os.cpu_count() or 2
