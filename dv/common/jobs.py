"""Job slots shared through the make jobserver."""

import contextlib
import os
import re
import select
import shutil
import subprocess
import sys
import tempfile
import time

FIFO = re.compile(r"--jobserver-auth=fifo:(\S+)")
JOBS_FLAG = re.compile(r"(^|\s)-j\s*(\d*)(?=\s|$)")
# Seconds to wait for a lent slot to come back before leaving it to make
RETURN_WAIT = 1800


def cores():
    """Count the cores this process may run on, as taskset sets them."""
    return len(os.sched_getaffinity(0))


def jobserver():
    """Return the path of the jobserver fifo in MAKEFLAGS, or None."""
    match = FIFO.search(os.environ.get("MAKEFLAGS", ""))
    return match.group(1) if match else None


def total():
    """Return the number of slots of the jobserver in MAKEFLAGS."""
    counts = [int(match.group(2)) for match in JOBS_FLAG.finditer(os.environ.get("MAKEFLAGS", "")) if match.group(2)]
    return counts[-1] if counts else 1


@contextlib.contextmanager
def share(jobs, lend):
    """Run the body with a jobserver that this process and its children take slots from.

    A jobserver from make is kept, so that every target of one make run draws
    on the same slots. Otherwise a fifo of jobs slots is made. A process that
    only waits for its children lends them its own slot, which make counts as
    taken while the process runs, and takes it back at the end.
    """
    folder = None
    lent = None
    if jobserver() is None:
        folder = tempfile.mkdtemp(prefix="ptr-jobs-")
        path = os.path.join(folder, "jobserver")
        os.mkfifo(path)
        fifo = os.open(path, os.O_RDWR)
        os.write(fifo, b"+" * (jobs if lend else jobs - 1))
        # Put the options first with a leading space, as make writes them, because
        # make ignores a MAKEFLAGS that starts with a dash and no space
        flags = JOBS_FLAG.sub(" ", os.environ.get("MAKEFLAGS", "")).strip()
        if flags and not flags.startswith("-"):
            flags = "-" + flags
        os.environ["MAKEFLAGS"] = f" -j{jobs} --jobserver-auth=fifo:{path} {flags}".rstrip()
    elif lend:
        lent = os.open(jobserver(), os.O_RDWR | os.O_NONBLOCK)
        os.write(lent, b"+")
    try:
        yield
    finally:
        if folder:
            os.close(fifo)
            shutil.rmtree(folder, ignore_errors=True)
        if lent is not None:
            take_back(lent)


def take_back(fifo):
    # Wait for a free slot as the other jobs do, since they may hold every slot for a while
    deadline = time.monotonic() + RETURN_WAIT
    while time.monotonic() < deadline:
        select.select([fifo], [], [], deadline - time.monotonic())
        try:
            if os.read(fifo, 1):
                os.close(fifo)
                return
        except BlockingIOError:
            pass
    print("jobs: a lent slot did not come back, so make runs one job more", flush=True)
    os.close(fifo)


class Slot:
    """Hold one slot of the jobserver in MAKEFLAGS while a job runs; without one, run at once."""

    def __init__(self):
        self.fifo = None
        self.token = None

    def __enter__(self):
        path = jobserver()
        if path is not None:
            self.fifo = os.open(path, os.O_RDWR)
            self.token = os.read(self.fifo, 1)
        return self

    def __exit__(self, *exc):
        if self.fifo is not None:
            os.write(self.fifo, self.token)
            os.close(self.fifo)
        self.fifo = self.token = None
        return False


def main():
    # Run one command in a number of slots, or give it a jobserver to share
    arguments = sys.argv[1:]
    if not arguments or arguments[0] not in ("run", "share"):
        print("usage: python3 dv/common/jobs.py run [--slots N] COMMAND [ARG ...]\n"
              "       python3 dv/common/jobs.py share COMMAND [ARG ...]")
        return 2
    if arguments[0] == "share":
        with share(cores(), lend=True):
            return subprocess.run(arguments[1:]).returncode
    count = 1
    if arguments[1:2] == ["--slots"]:
        count = int(arguments[2])
        arguments = arguments[2:]
    with contextlib.ExitStack() as stack:
        # Never ask for more slots than the jobserver has
        for _ in range(min(count, total()) if jobserver() else 0):
            stack.enter_context(Slot())
        return subprocess.run(arguments[1:]).returncode


if __name__ == "__main__":
    sys.exit(main())
