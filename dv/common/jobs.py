"""Job slots shared through the make jobserver."""

import contextlib
import fcntl
import os
import re
import subprocess
import sys
import tempfile
import time

FIFO = re.compile(r"--jobserver-auth=fifo:(\S+)")
JOBS_FLAG = re.compile(r"(^|\s)-j\s*\d*(?=\s|$)")


# Jobserver fifos this process made, kept open while it runs so that they never read empty
OWN_FIFOS = []


def cores():
    """Count the cores this process may run on, as taskset sets them."""
    return len(os.sched_getaffinity(0))


def jobserver():
    """Return the path of the jobserver fifo that make handed down, or None."""
    match = FIFO.search(os.environ.get("MAKEFLAGS", ""))
    return match.group(1) if match else None


def start(jobs, name):
    """Give this process and its children a jobserver and a shared slot of their own.

    A jobserver from make is kept, so that every target of one make run draws
    on the same slots. Otherwise a fifo with jobs - 1 tokens is made, because
    this process holds the first slot as make's own children do.
    """
    folder = tempfile.mkdtemp(prefix=f"ptr-{name}-")
    if jobserver() is None:
        path = os.path.join(folder, "jobserver")
        os.mkfifo(path)
        OWN_FIFOS.append(os.open(path, os.O_RDWR))
        os.write(OWN_FIFOS[-1], b"+" * (jobs - 1))
        flags = JOBS_FLAG.sub(" ", os.environ.get("MAKEFLAGS", "")).strip()
        os.environ["MAKEFLAGS"] = f"{flags} -j{jobs} --jobserver-auth=fifo:{path}".strip()
    os.environ["PTR_SLOT_LOCK"] = os.path.join(folder, "slot.lock")
    return folder


class Slot:
    """Hold one job slot while a job runs.

    The group's own slot is a lock file named by PTR_SLOT_LOCK, and any
    further slot is a token read from the jobserver. Without a jobserver
    every job runs at once.
    """

    def __init__(self):
        self.lock = None
        self.fifo = None
        self.token = None

    def __enter__(self):
        path = jobserver()
        lock_path = os.environ.get("PTR_SLOT_LOCK")
        if path is None or lock_path is None:
            return self
        lock = os.open(lock_path, os.O_RDWR | os.O_CREAT, 0o644)
        fifo = os.open(path, os.O_RDWR | os.O_NONBLOCK)
        while True:
            try:
                fcntl.flock(lock, fcntl.LOCK_EX | fcntl.LOCK_NB)
                self.lock = lock
                os.close(fifo)
                return self
            except BlockingIOError:
                pass
            try:
                token = os.read(fifo, 1)
            except BlockingIOError:
                token = b""
            if token:
                self.fifo, self.token = fifo, token
                os.close(lock)
                return self
            time.sleep(0.2)

    def __exit__(self, *exc):
        if self.lock is not None:
            os.close(self.lock)
        if self.fifo is not None:
            os.write(self.fifo, self.token)
            os.close(self.fifo)
        self.lock = self.fifo = self.token = None
        return False


def main():
    # Run one command in one or more slots, for shell scripts
    arguments = sys.argv[1:]
    if arguments[:1] != ["run"]:
        print("usage: python3 dv/common/jobs.py run [--slots N] COMMAND [ARG ...]")
        return 2
    count = 1
    if arguments[1:2] == ["--slots"]:
        count = int(arguments[2])
        arguments = arguments[2:]
    with contextlib.ExitStack() as stack:
        for _ in range(count):
            stack.enter_context(Slot())
        return subprocess.run(arguments[1:]).returncode


if __name__ == "__main__":
    sys.exit(main())
