# =============================================================================
# jobslots.py : job slots shared with the make jobserver, and a memory ledger
# =============================================================================

import fcntl
import os
import re
import select
import stat
import threading
import time

OWN = "own"
FREE = "free"


class JobSlots:
    """Job slots of the GNU make that started this process.

    Make gives every recipe one slot of its own. Each further slot of a runner
    is a token taken from the jobserver and given back when its job ends, so
    the runners and proofs of one make share the cores that its -j names.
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

    def acquire(self):
        """One slot, waiting as long as it takes. The result is passed to release."""
        while True:
            slot = self.take(self.POLL)
            if slot is not None:
                return slot

    def release(self, slot):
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


# =============================================================================
# Memory
# =============================================================================

LEDGER_ENV = "GV_MEMORY_LEDGER"


def memory_total_gb():
    """Physical memory in GB, from /proc/meminfo."""
    with open("/proc/meminfo") as meminfo:
        for line in meminfo:
            if line.startswith("MemTotal:"):
                return int(line.split()[1]) / 1e6
    raise RuntimeError("no MemTotal line in /proc/meminfo")


class MemoryLedger:
    """Memory that the large builds of every runner of one check share.

    The core count bounds the jobs of a make, but not their memory: the
    top-level harness builds and elaborations take several GB each, and five
    of them beside the mutant builds once ran a 24 GB machine out of memory.
    Each large job therefore reserves its expected peak in a ledger file
    before it starts and gives it back when it ends, and waits while the
    reservations of live processes and its own would pass the budget, a
    fraction of physical memory. A job whose reservation alone passes the
    budget starts when the ledger is empty. Every runner that one make starts,
    and the runners of the mutant copies, find the same ledger through the
    environment, and an entry of a process that has ended is dropped.
    """

    # Share of physical memory that the reservations may take. The rest is
    # left to the jobs that reserve nothing: unit builds, runs and proofs.
    SHARE = 0.7
    POLL = 1.0

    def __init__(self, path):
        self.path = str(path)
        self.budget = memory_total_gb() * self.SHARE
        self.count = 0
        self.lock = threading.Lock()

    @classmethod
    def shared(cls, default):
        """The ledger named by the environment, or default, which is then
        named in the environment for the processes this one starts."""
        path = os.environ.get(LEDGER_ENV) or str(default)
        os.environ[LEDGER_ENV] = path
        os.makedirs(os.path.dirname(os.path.abspath(path)), exist_ok=True)
        return cls(path)

    @staticmethod
    def alive(pid):
        try:
            os.kill(pid, 0)
        except ProcessLookupError:
            return False
        except PermissionError:
            return True
        return True

    def _update(self, change):
        """Apply change to the live entries under an exclusive file lock.
        change takes and returns a list of (pid, token, gb) and may return
        None to leave the file as it was."""
        fd = os.open(self.path, os.O_RDWR | os.O_CREAT, 0o644)
        try:
            fcntl.flock(fd, fcntl.LOCK_EX)
            with os.fdopen(os.dup(fd), "r+") as ledger:
                entries = []
                for line in ledger.read().splitlines():
                    fields = line.split()
                    if len(fields) != 3:
                        raise RuntimeError(f"{self.path}: unreadable line {line!r}")
                    pid, token, gb = int(fields[0]), fields[1], float(fields[2])
                    if self.alive(pid):
                        entries.append((pid, token, gb))
                result = change(entries)
                if result is not None:
                    ledger.seek(0)
                    ledger.truncate()
                    ledger.write("".join(f"{p} {t} {g:.2f}\n" for p, t, g in result))
                return result is not None
        finally:
            os.close(fd)

    def try_reserve(self, gb):
        """A token for gb GB if the budget has room now, else None."""
        with self.lock:
            self.count += 1
            token = f"{os.getpid()}.{threading.get_ident()}.{self.count}"

        def change(entries):
            used = sum(entry[2] for entry in entries)
            if entries and used + gb > self.budget:
                return None
            return entries + [(os.getpid(), token, gb)]

        return token if self._update(change) else None

    def reserve(self, gb):
        """A token for gb GB, waiting as long as it takes. Pass it to release."""
        while True:
            token = self.try_reserve(gb)
            if token is not None:
                return token
            time.sleep(self.POLL)

    def release(self, token):
        self._update(lambda entries: [entry for entry in entries if entry[1] != token])


def main():
    """jobslots.py GB COMMAND...: run COMMAND with GB reserved in the ledger
    that the environment names (GV_MEMORY_LEDGER), or directly without one."""
    import subprocess
    import sys
    if len(sys.argv) < 3:
        print("usage: jobslots.py GB COMMAND...", file=sys.stderr)
        return 2
    gb = float(sys.argv[1])
    path = os.environ.get(LEDGER_ENV)
    if not path:
        return subprocess.call(sys.argv[2:])
    ledger = MemoryLedger(path)
    token = ledger.reserve(gb)
    try:
        return subprocess.call(sys.argv[2:])
    finally:
        ledger.release(token)


if __name__ == "__main__":
    raise SystemExit(main())
