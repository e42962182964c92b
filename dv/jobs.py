#!/usr/bin/env python3
# =============================================================================
# jobs.py : job slots and longest-first scheduling for the runners
# =============================================================================
import concurrent.futures
import fcntl
import json
import os
import select
import threading
import time
import traceback

OWN, LOCAL, TOKEN = "own", "local", "token"


# =============================================================================
# Job slots
# =============================================================================
def server_auth(makeflags):
    """make's job server from MAKEFLAGS, as ("fifo", path) or ("pipe", r, w).

    The last option counts, because make appends one that revokes the server
    for a recipe that it does not take as recursive.
    """
    found = None
    for word in (makeflags or "").split():
        for option in ("--jobserver-auth=", "--jobserver-fds="):
            if word.startswith(option):
                found = word[len(option):]
    if not found:
        return None
    if found.startswith("fifo:"):
        return ("fifo", found[5:])
    read, _, write = found.partition(",")
    try:
        read, write = int(read), int(write)
    except ValueError:
        return None
    return ("pipe", read, write) if read >= 0 and write >= 0 else None


class Slot:
    def __init__(self, kind, weight, byte=None):
        self.kind, self.weight, self.byte = kind, weight, byte


class Slots:
    """Job slots: at most `jobs` at once, and under make's job server every
    job beyond the first also holds one of its tokens."""

    def __init__(self, jobs, makeflags=None):
        self.limit = max(1, jobs)
        self.read_fd = self.write_fd = None
        self.pipe_fds = ()
        self.lock = threading.Lock()
        self.used = 0
        self.own_free = True
        self.held = []
        self.closed = False
        self.wake_read, self.wake_write = os.pipe()
        os.set_blocking(self.wake_read, False)
        os.set_blocking(self.wake_write, False)
        auth = server_auth(os.environ.get("MAKEFLAGS", "")
                           if makeflags is None else makeflags)
        try:
            self._connect(auth)
        except OSError:
            self.read_fd = self.write_fd = None

    def _connect(self, auth):
        if auth is None:
            return
        if auth[0] == "fifo":
            self.read_fd = os.open(auth[1], os.O_RDONLY | os.O_NONBLOCK)
            self.write_fd = os.open(auth[1], os.O_WRONLY)
            return
        # The pipe is opened again through /proc, so that it can be read
        # without blocking while make and its other jobs keep their own mode.
        for fd in auth[1:]:
            fcntl.fcntl(fd, fcntl.F_GETFD)
        self.read_fd = os.open("/proc/self/fd/%d" % auth[1],
                               os.O_RDONLY | os.O_NONBLOCK)
        self.write_fd = os.open("/proc/self/fd/%d" % auth[2], os.O_WRONLY)
        self.pipe_fds = auth[1:]

    @property
    def shared(self):
        return self.read_fd is not None

    def server_fds(self):
        """Descriptors that a make started by a job needs to join the job
        server of the pipe form."""
        return self.pipe_fds if self.shared else ()

    def describe(self):
        if self.shared:
            return "make's job server, at most %d" % self.limit
        return "%d jobs" % self.limit

    def try_take(self, weight=1):
        """A slot for a job of `weight` local slots, or None when none is
        free. A shared job counts one, because its own make takes tokens."""
        weight = 1 if self.shared else min(max(1, weight), self.limit)
        with self.lock:
            if self.closed or self.used + weight > self.limit:
                return None
            if self.own_free:
                self.own_free = False
                self.used += weight
                return Slot(OWN, weight)
            if not self.shared:
                self.used += weight
                return Slot(LOCAL, weight)
            try:
                byte = os.read(self.read_fd, 1)
            except BlockingIOError:
                return None
            if not byte:
                raise RuntimeError("make's job server has closed")
            self.held.append(byte)
            self.used += weight
            return Slot(TOKEN, weight, byte)

    def give(self, slot):
        with self.lock:
            self.used -= slot.weight
            if slot.kind == OWN:
                self.own_free = True
            elif slot.kind == TOKEN and not self.closed:
                self.held.remove(slot.byte)
                os.write(self.write_fd, slot.byte)
        self.wake()

    def wake(self):
        try:
            os.write(self.wake_write, b".")
        except BlockingIOError:
            pass

    def wait(self, token=False, timeout=None):
        """Sleeps until a job ends, or with `token` set until a token may be
        free as well."""
        watch = [self.wake_read]
        with self.lock:
            if token and self.shared and not self.own_free \
                    and self.used < self.limit:
                watch.append(self.read_fd)
        select.select(watch, [], [], timeout)
        try:
            while os.read(self.wake_read, 256):
                pass
        except BlockingIOError:
            pass

    def close(self):
        """Gives every token back, also those of jobs still running."""
        with self.lock:
            if self.closed:
                return
            self.closed = True
            for byte in self.held:
                os.write(self.write_fd, byte)
            self.held = []
        for fd in (self.read_fd, self.write_fd, self.wake_read,
                   self.wake_write):
            if fd is not None:
                os.close(fd)


# =============================================================================
# Jobs
# =============================================================================
class Job:
    """One unit of work. It starts once every job in `after` has ended, pass
    or fail, and `action` decides what a failed one means for it."""

    def __init__(self, name, action, after=(), estimate=0.0, weight=1):
        self.name = name
        self.action = action
        self.after = list(after)
        self.estimate = estimate
        self.weight = weight
        self.result = None
        self.error = None
        self.seconds = 0.0
        self.done = False

    @property
    def ok(self):
        return self.done and self.error is None

    def guess(self):
        return self.estimate() if callable(self.estimate) else self.estimate


def critical_paths(jobs):
    """Estimated time from the start of each job to the end of the longest
    chain of jobs that wait on it."""
    waiting = {id(job): [] for job in jobs}
    for job in jobs:
        for before in job.after:
            if id(before) in waiting:
                waiting[id(before)].append(job)
    paths = {}

    def path(job):
        if id(job) not in paths:
            paths[id(job)] = job.guess() + max(
                [path(later) for later in waiting[id(job)]] + [0.0])
        return paths[id(job)]

    for job in jobs:
        path(job)
    return paths


def run(jobs, slots, report):
    """Runs every job, the ready job with the longest chain first, and calls
    report(job) in this thread as each one ends. Tokens held by jobs still
    running are given back if this is left by an exception."""
    pending = list(jobs)
    running = {}
    finished = []
    finished_lock = threading.Lock()

    def work(job, slot):
        start = time.time()
        try:
            job.result = job.action()
        except Exception:
            job.error = traceback.format_exc()
        finally:
            job.seconds = time.time() - start
            with finished_lock:
                finished.append(job)
            slots.give(slot)

    pool = concurrent.futures.ThreadPoolExecutor(slots.limit)
    try:
        while pending or running:
            with finished_lock:
                ended, finished[:] = finished[:], []
            for job in ended:
                running.pop(id(job)).result()
                job.done = True
                report(job)
            ready = [j for j in pending if all(b.done for b in j.after)]
            if ready:
                paths = critical_paths(pending)
                ready.sort(key=lambda j: -paths[id(j)])
                # A lighter job may take the slots left beside a heavier one
                tried, started = set(), False
                for job in ready:
                    if job.weight in tried:
                        continue
                    tried.add(job.weight)
                    slot = slots.try_take(job.weight)
                    if slot is not None:
                        pending.remove(job)
                        running[id(job)] = pool.submit(work, job, slot)
                        started = True
                        break
                if started:
                    continue
            if ended:
                continue
            slots.wait(token=bool(ready), timeout=1.0)
    finally:
        pool.shutdown(wait=True, cancel_futures=True)
        slots.close()


# =============================================================================
# Run times of earlier runs
# =============================================================================
def load_times(path):
    try:
        with open(path) as handle:
            return json.load(handle)
    except (OSError, ValueError):
        return {}


def save_times(path, jobs, times):
    times = dict(times)
    times.update({job.name: round(job.seconds, 1) for job in jobs if job.ok})
    with open(path, "w") as handle:
        json.dump(times, handle, indent=1, sort_keys=True)


def total_line(target, jobs, slots, start):
    busy = sum(job.seconds for job in jobs)
    return ("%s total: %d jobs, %.1f s of job time, %.1f s wall on %s"
            % (target, len(jobs), busy, time.time() - start, slots.describe()))
