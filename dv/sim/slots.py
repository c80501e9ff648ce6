#!/usr/bin/env python3
"""Job slots shared by the runners that CI starts side by side.

A pool is a folder that holds one lock file per slot. A job holds an
exclusive flock on one of them while it runs, so the runners never run more
jobs between them than the pool has slots. The kernel drops the lock when
the last process holding it ends, so a runner that dies gives its slots
back. Each runner still keeps to its own --jobs. Without a pool, taking a
slot never waits. The suite, coverage and mutant runners start their jobs
through schedule(), which takes the slots, orders the jobs and keeps their
dependencies.

As a command it creates a pool, runs one command in a slot, or runs a CI
stage so that no process of the stage outlives it:

    slots.py create DIR COUNT
    slots.py run DIR -- COMMAND...
    slots.py stage -- COMMAND...
"""
import contextlib
import ctypes
import fcntl
import os
import random
import shutil
import signal
import sys
import threading
import time
import traceback
from pathlib import Path

SLOT_PREFIX = "slot."
TURNSTILE = "turnstile"
POLL_SECONDS = 0.2
PR_SET_CHILD_SUBREAPER = 36


class Slot:
    """A slot held through an open file. Closing it, or the end of every
    process that shares the file, gives the slot back."""

    def __init__(self, fd=None):
        self.fd = fd

    def release(self):
        if self.fd is not None:
            os.close(self.fd)
            self.fd = None

    def __del__(self):
        self.release()


def slot_files(path):
    files = sorted(Path(path).glob(SLOT_PREFIX + "*"))
    if not files:
        raise SystemExit(f"job pool {path} holds no slot")
    return files


class JobPool:
    def __init__(self, path=None):
        self.files = slot_files(path) if path else None
        self.turnstile = Path(path) / TURNSTILE if path else None

    def try_take(self):
        """A free slot, or None when every slot is held."""
        start = random.randrange(len(self.files))
        for index in range(len(self.files)):
            fd = os.open(self.files[(start + index) % len(self.files)], os.O_RDWR)
            try:
                fcntl.flock(fd, fcntl.LOCK_EX | fcntl.LOCK_NB)
            except BlockingIOError:
                os.close(fd)
                continue
            except BaseException:
                os.close(fd)
                raise
            return Slot(fd)
        return None

    def take(self):
        """Wait for a free slot and return it."""
        if self.files is None:
            return Slot()
        slot = self.try_take()
        if slot is not None:
            return slot

        # Only the holder of the turnstile polls the slots, and the other
        # waiters sleep in the kernel, so that the CPU time of the wait does
        # not grow with the number of waiters.
        fd = os.open(self.turnstile, os.O_RDWR | os.O_CREAT, 0o644)
        try:
            fcntl.flock(fd, fcntl.LOCK_EX)
            while True:
                slot = self.try_take()
                if slot is not None:
                    return slot
                time.sleep(POLL_SECONDS)
        finally:
            os.close(fd)

    def take_many(self, count):
        """Wait for count free slots, or every slot of a smaller pool, and
        return them. No slot is held while waiting for the others, so that
        two runners never hold part of what each needs."""
        if self.files is None:
            return [Slot() for _ in range(count)]
        while True:
            slots = [self.take()]
            while len(slots) < min(count, len(self.files)):
                slot = self.try_take()
                if slot is None:
                    break
                slots.append(slot)
            if len(slots) == min(count, len(self.files)):
                return slots
            for slot in slots:
                slot.release()
            time.sleep(POLL_SECONDS)

    def give(self, slot):
        slot.release()


# SCHEDULE
class Task:
    """One job of a schedule. work() returns (result, CPU seconds), and the
    task keeps both with its wall seconds. A task whose work raises, or that
    never starts, has failed as its result. then(task), when given, returns
    the tasks that the ended task releases, or None to stop every task not
    yet started. An error in then stops them too, and schedule() raises it
    once the running tasks have ended."""

    def __init__(self, work, rank=(), slots=1, after=(), then=None, failed=None):
        self.work = work
        self.rank = rank
        self.slots = slots
        self.after = list(after)
        self.then = then
        self.failed = failed
        self.result = failed
        self.cpu = 0.0
        self.seconds = 0.0
        self.ended = False


def schedule(tasks, slots, pool=None):
    """Run each task once every task in its after list has ended, the lowest
    rank first, on at most slots slots at a time and no more than the shared
    job pool gives. Returns the tasks that never started, whether a stop left
    them or they wait for a task that never ends."""
    lock = threading.Condition()
    pending = list(tasks)
    free = slots
    running = 0
    stopped = False
    errors = []
    pool = pool or JobPool()

    def first_ready():
        if stopped:
            return None
        ready = (task for task in pending if all(before.ended for before in task.after))
        return min(ready, key=lambda task: task.rank, default=None)

    def worker(task, tokens):
        nonlocal free, running, stopped
        start = time.time()
        # A SystemExit in a thread would end the thread alone and leave the
        # schedule waiting, so every exception counts as a failed task.
        try:
            task.result, task.cpu = task.work()
        except BaseException:  # noqa: BLE001
            traceback.print_exc()
            task.result = task.failed
        task.seconds = time.time() - start
        for token in tokens:
            pool.give(token)
        with lock:
            # Released tasks join before this one counts as ended, so that
            # nothing waiting for them starts early.
            try:
                released = task.then(task) if task.then else []
            except BaseException as exc:  # noqa: BLE001
                traceback.print_exc()
                errors.append(exc)
                released = None
            if released is None:
                stopped = True
            else:
                pending.extend(released)
            task.ended = True
            free += task.slots
            running -= 1
            lock.notify()

    with lock:
        while running or (pending and not stopped):
            # Strictly in rank order, so that a wide task is not starved by
            # narrow ones. A task wider than the pool runs alone.
            task = first_ready()
            if task is None and not running:
                break
            if task is None or (task.slots > free and running):
                lock.wait()
                continue

            # The wait for the shared pool leaves the lock free, and the task
            # that ranks first once the slots are there is the one started.
            width = min(task.slots, slots)
            lock.release()
            try:
                tokens = pool.take_many(width)
            finally:
                lock.acquire()
            task = first_ready()
            if task is None or (task.slots > free and running) or min(task.slots, slots) != width:
                for token in tokens:
                    pool.give(token)
                continue
            pending.remove(task)
            free -= task.slots
            running += 1
            threading.Thread(target=worker, args=(task, tokens), daemon=True).start()
    if errors:
        raise RuntimeError("a task ended in an error of its then hook") from errors[0]
    return pending


def create(path, count):
    """A pool of count slots in path, in place of any pool there."""
    if count < 1:
        raise SystemExit(f"a job pool needs at least one slot, not {count}")
    folder = Path(path)
    if folder.is_dir() and not folder.is_symlink():
        shutil.rmtree(folder)
    elif folder.exists() or folder.is_symlink():
        folder.unlink()
    folder.mkdir(parents=True)
    for index in range(count):
        (folder / f"{SLOT_PREFIX}{index}").touch()
    (folder / TURNSTILE).touch()


def run_in_slot(path, command):
    """Take a slot and become the command. The lock stays open in the
    command and in every child that inherits its files, so the slot is held
    until the last of them ends."""
    slot = JobPool(path).take()
    os.set_inheritable(slot.fd, True)
    os.execvp(command[0], command)


# STAGES
def descendants(root=None):
    """Process ids below root (this process by default) in the process tree,
    each with whether it has children of its own. As the subreaper of a
    stage, this process also adopts the orphans of the stage, whatever their
    session, and GNU timeout moves the simulator into a process group of its
    own, so the tree is walked instead of signalling a group."""
    children = {}
    for entry in Path("/proc").iterdir():
        if not entry.name.isdigit():
            continue
        try:
            fields = (entry / "stat").read_text().rsplit(")", 1)[1].split()
        except (OSError, IndexError):
            continue
        children.setdefault(int(fields[1]), []).append(int(entry.name))
    found = []
    stack = [os.getpid() if root is None else root]
    while stack:
        for child in children.get(stack.pop(), []):
            found.append((child, child in children))
            stack.append(child)
    return found


def signal_all(number):
    pids = [pid for pid, _ in descendants()]
    for pid in pids:
        with contextlib.suppress(OSError):
            os.kill(pid, number)
    return pids


def run_stage(command, grace=10.0):
    """Run a command as a CI stage and return its exit status, 128 plus the
    signal number when a signal ended it.

    A SIGTERM, SIGINT or SIGHUP to the stage goes to every process of it,
    and a SIGKILL follows after the grace seconds. Processes left once the
    command has ended are killed, so that no stage leaves work behind."""
    libc = ctypes.CDLL(None, use_errno=True)
    if libc.prctl(PR_SET_CHILD_SUBREAPER, 1, 0, 0, 0) != 0:
        raise SystemExit(f"stage: cannot adopt orphans: {os.strerror(ctypes.get_errno())}")
    stopping = []

    def stop(number, _frame):
        if not stopping:
            stopping.append(time.time())
            print(f"stage: signal {number}, stopping {len(signal_all(signal.SIGTERM))} processes",
                  flush=True)

    for number in (signal.SIGTERM, signal.SIGINT, signal.SIGHUP):
        signal.signal(number, stop)
    leader = os.fork()
    if leader == 0:
        for number in (signal.SIGTERM, signal.SIGINT, signal.SIGHUP):
            signal.signal(number, signal.SIG_DFL)
        try:
            os.execvp(command[0], command)
        except OSError as exc:
            print(f"stage: cannot run {command[0]}: {exc}", file=sys.stderr, flush=True)
        os._exit(127)

    # Reap the leader and every adopted orphan. The poll lets a stop that
    # has outlived its grace end in a SIGKILL.
    code = None
    while True:
        try:
            pid, status = os.waitpid(-1, os.WNOHANG)
        except ChildProcessError:
            break
        if pid == leader:
            code = os.waitstatus_to_exitcode(status)
            code = 128 - code if code < 0 else code
            left = signal_all(signal.SIGKILL)
            if left:
                print(f"stage: {len(left)} processes left by {command[0]} killed", flush=True)
        elif pid == 0:
            if code is not None or (stopping and time.time() > stopping[0] + grace):
                signal_all(signal.SIGKILL)
            time.sleep(0.2)
    if code is None:
        code = 1
    if stopping and code == 0:
        code = 128 + signal.SIGTERM
    return code


def main(argv):
    if len(argv) == 3 and argv[0] == "create":
        create(argv[1], int(argv[2]))
        return 0
    if len(argv) >= 4 and argv[0] == "run" and argv[2] == "--":
        run_in_slot(argv[1], argv[3:])
    if len(argv) >= 3 and argv[0] == "stage" and argv[1] == "--":
        return run_stage(argv[2:])
    print(__doc__.split("\n\n")[-1].rstrip(), file=sys.stderr)
    return 2


if __name__ == "__main__":
    sys.exit(main(sys.argv[1:]))
