"""Job slots shared by runners that run side by side.

The pool is a named pipe that holds one byte for every free slot. A runner
takes a byte before it starts a job and writes it back when the job ends,
so the runners that CI starts together never run more jobs between them
than the pool holds. Each runner still keeps to its own --jobs. Without a
pool, taking a slot never waits.
"""
import contextlib
import os
import stat


class JobPool:
    def __init__(self, path=None):
        self.fd = None
        if path:
            if not stat.S_ISFIFO(os.stat(path).st_mode):
                raise SystemExit(f"job pool {path} is not a named pipe")
            # Read and write, so that the open does not wait for a writer and
            # a read waits for a byte instead of seeing the end of the pipe.
            self.fd = os.open(path, os.O_RDWR)

    def take(self):
        """Wait for a free slot; return the byte to give back."""
        if self.fd is None:
            return b""
        while True:
            token = os.read(self.fd, 1)
            if token:
                return token

    def give(self, token):
        if self.fd is not None:
            os.write(self.fd, token)

    @contextlib.contextmanager
    def slot(self):
        token = self.take()
        try:
            yield
        finally:
            self.give(token)
