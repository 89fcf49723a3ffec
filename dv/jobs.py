# =============================================================================
# jobs.py
# Job slots shared with make's jobserver
# =============================================================================

import contextlib
import os
import re
import select
import threading


def cores():
    """Cores this process may run on, as nproc counts them."""
    return len(os.sched_getaffinity(0))


STEP_BACK = object()


class Slots:
    """Bounds the jobs that a runner has going at once.

    Under make -j the slots are the tokens of make's jobserver, so that all targets of one make
    call share its job count. The runner owns one slot, the one make started it in, and reads a
    token from the jobserver for every further one. Without a jobserver it runs up to jobs at once.
    Make 4.4 names its jobserver fifo in MAKEFLAGS for every recipe, so a runner's recipe line
    needs no `+`, and make -n only prints it.
    """

    def __init__(self, jobs):
        flags = os.environ.get("MAKEFLAGS", "")
        fifo = re.search(r"--jobserver-auth=fifo:(\S+)", flags)
        total = re.search(r"(?:^|\s)-j(\d+)", flags)
        self.fifo = None
        self.size = jobs
        if fifo and os.path.exists(fifo.group(1)):
            self.fifo = os.open(fifo.group(1), os.O_RDWR | os.O_NONBLOCK)
            self.size = min(jobs, int(total.group(1))) if total else jobs
        self.local = threading.Semaphore(self.size)
        self.lock = threading.Lock()
        self.gather = threading.Lock()
        self.gathering = threading.Condition()
        self.gathers = 0
        self.own_free = True

    def take(self, gathering=False):
        # A job of one slot steps back while a job of several gathers its slots, because the
        # runner's queue of one-slot jobs would otherwise take every freed slot first.
        while True:
            self.local.acquire()
            token = self.poll(gathering)
            if token is not STEP_BACK:
                return token
            self.local.release()
            with self.gathering:
                self.gathering.wait_for(lambda: self.gathers == 0)

    def poll(self, gathering):
        # Wait for a token or for the own slot, whichever is free first.
        while True:
            if not gathering and self.gathers:
                return STEP_BACK
            if self.fifo is None:
                return None
            with self.lock:
                if self.own_free:
                    self.own_free = False
                    return None
            try:
                return os.read(self.fifo, 1)
            except BlockingIOError:
                select.select([self.fifo], [], [], 0.5)

    def give(self, token):
        if token is None:
            with self.lock:
                self.own_free = True
        else:
            os.write(self.fifo, token)
        self.local.release()

    @contextlib.contextmanager
    def slot(self, count=1):
        """Holds count slots, at most all there are, for a job that runs count processes.

        Only one runner of a make call may ask for more than one slot, or two runners could each
        hold a part of the slots and wait for the rest.
        """
        tokens = []
        try:
            if count > 1:
                with self.gather:
                    self.count_gather(1)
                    try:
                        for _ in range(min(count, self.size)):
                            tokens.append(self.take(gathering=True))
                    finally:
                        self.count_gather(-1)
            else:
                tokens.append(self.take())
            yield
        finally:
            for token in tokens:
                self.give(token)

    def count_gather(self, step):
        with self.gathering:
            self.gathers += step
            self.gathering.notify_all()
