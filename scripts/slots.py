"""Job slots shared with make."""

import atexit
import os
import re
import select
import shutil
import tempfile
import threading

AUTH = re.compile(r"--jobserver-(?:auth|fds)=(\S+)")


class Slots:
    """Job slots of the make jobserver above, or of a pool of our own.

    A process that make starts owns one slot without a token, and takes a
    token from the jobserver for every further job. Without a jobserver the
    pool is made here, as a fifo that the make and Verilator runs below share.
    """

    def __init__(self, jobs):
        self.lock = threading.Lock()
        self.own_free = True
        self.read_fd = self.write_fd = None
        auth = AUTH.findall(os.environ.get("MAKEFLAGS", ""))
        if auth:
            self.attach(auth[-1])
        if self.read_fd is None:
            self.create(max(1, jobs))

    def attach(self, auth):
        try:
            if auth.startswith("fifo:"):
                self.read_fd = self.write_fd = os.open(auth[5:], os.O_RDWR | os.O_NONBLOCK)
            else:
                # Open the pipe afresh, because make reads its own end blocking
                read_fd, write_fd = (int(word) for word in auth.split(","))
                self.read_fd = os.open(f"/proc/self/fd/{read_fd}", os.O_RDONLY | os.O_NONBLOCK)
                self.write_fd = write_fd
                os.fstat(write_fd)
        except (OSError, ValueError):
            self.read_fd = self.write_fd = None

    def create(self, jobs):
        folder = tempfile.mkdtemp(prefix="slots-")
        atexit.register(shutil.rmtree, folder, True)
        path = os.path.join(folder, "fifo")
        os.mkfifo(path)
        fd = os.open(path, os.O_RDWR | os.O_NONBLOCK)
        os.write(fd, b"+" * (jobs - 1))
        self.read_fd = self.write_fd = fd
        flags, separator, overrides = os.environ.get("MAKEFLAGS", "").partition(" -- ")
        os.environ["MAKEFLAGS"] = f"{flags} -j{jobs} --jobserver-auth=fifo:{path}{separator}{overrides}"

    def acquire(self):
        """Wait for a slot; the result goes back to release()."""
        while True:
            with self.lock:
                if self.own_free:
                    self.own_free = False
                    return None
            # Poll, so that a waiter also sees our own slot come free
            ready, _, _ = select.select([self.read_fd], [], [], 0.2)
            if ready:
                try:
                    token = os.read(self.read_fd, 1)
                except BlockingIOError:
                    continue
                if token:
                    return token

    def release(self, token):
        if token is None:
            with self.lock:
                self.own_free = True
        else:
            os.write(self.write_fd, token)


class Task:
    def __init__(self, function, after, rank, group):
        self.function = function
        self.after = list(after)
        self.rank = rank
        self.group = group
        self.done = False


class Schedule:
    """Tasks with prerequisites, each run in a slot, the best ranked first.

    rank is called when a slot comes free, so that it can use what the tasks
    done so far have measured. limits caps how many tasks of a group run at
    once. A task that raises stops nothing else, and the first error is
    raised again once every task has ended.
    """

    def __init__(self, slots, width, limits=None):
        self.slots = slots
        self.width = max(1, width)
        self.limits = limits or {}
        self.running = {}
        self.pending = []
        self.errors = []
        self.changed = threading.Condition()

    def add(self, function, after=(), rank=lambda: (), group=None):
        task = Task(function, after, rank, group)
        self.pending.append(task)
        return task

    def ready(self):
        return [task for task in self.pending if all(before.done for before in task.after)
                and self.running.get(task.group, 0) < self.limits.get(task.group, self.width)]

    def work(self):
        while True:
            with self.changed:
                while self.pending and not self.ready():
                    self.changed.wait()
                if not self.pending:
                    return
            token = self.slots.acquire()
            with self.changed:
                ready = self.ready()
                task = min(ready, key=lambda item: item.rank()) if ready else None
                if task is not None:
                    self.pending.remove(task)
                    self.running[task.group] = self.running.get(task.group, 0) + 1
            if task is None:
                self.slots.release(token)
                continue
            try:
                task.function()
            except BaseException as error:  # noqa: B036
                self.errors.append(error)
            finally:
                self.slots.release(token)
                with self.changed:
                    task.done = True
                    self.running[task.group] -= 1
                    self.changed.notify_all()

    def run(self):
        workers = [threading.Thread(target=self.work) for _ in range(self.width)]
        for worker in workers:
            worker.start()
        for worker in workers:
            worker.join()
        if self.errors:
            raise self.errors[0]
