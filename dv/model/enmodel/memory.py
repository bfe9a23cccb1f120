"""Sparse host memory with error ranges."""

import struct

PAGE = 4096


class Memory:
    def __init__(self):
        self.pages = {}
        self.errors = []

    def _page(self, number):
        page = self.pages.get(number)
        if page is None:
            page = self.pages[number] = bytearray(PAGE)
        return page

    def write(self, address, data):
        data = bytes(data)
        offset = 0
        while offset < len(data):
            number, start = divmod(address + offset, PAGE)
            count = min(PAGE - start, len(data) - offset)
            self._page(number)[start:start + count] = data[offset:offset + count]
            offset += count

    def read(self, address, count):
        out = bytearray()
        while len(out) < count:
            number, start = divmod(address + len(out), PAGE)
            take = min(PAGE - start, count - len(out))
            page = self.pages.get(number)
            out += page[start:start + take] if page is not None else bytes(take)
        return bytes(out)

    def read_u64(self, address):
        return struct.unpack("<Q", self.read(address, 8))[0]

    def write_u64(self, address, value):
        self.write(address, struct.pack("<Q", value))

    def add_error(self, low, high, kind, resp):
        """Bursts touching [low, high) of the given kind ("r" or "w") answer resp."""
        self.errors.append((low, high, kind, resp))

    def error(self, address, count, kind):
        """Response of the 64-byte lines that cover the access, 0 when all are OKAY."""
        first = address // 64 * 64
        last = (address + count + 63) // 64 * 64
        for low, high, error_kind, resp in self.errors:
            if error_kind == kind and low < last and first < high:
                return resp
        return 0

    def copy(self):
        other = Memory()
        other.pages = {number: bytearray(page) for number, page in self.pages.items()}
        other.errors = list(self.errors)
        return other
