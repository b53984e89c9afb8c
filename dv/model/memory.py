"""Sparse physical memory of 64-bit words that keeps every value each word has held."""

from bisect import bisect_right

from .constants import PAGE_SIZE, XLEN_MASK


class Memory:
    """Word memory with a version number that each write advances.

    A read can name an older version, which is how the checker replays a walk
    on the tables as they stood at some earlier time. Words never written read
    as zero. Listeners are called as listener(address, data_bytes) after each
    write so that a testbench can mirror the words into its bus memory.
    """

    def __init__(self, clock=None):
        self.version = 0
        self.clock = clock or (lambda: 0)
        self.version_times = [(0, float("-inf"))]
        self._current = {}
        self._history = {}
        self._errors = {}
        self._word_errors = {}
        self.listeners = []

    # Reads
    def read64(self, address, version=None):
        address &= ~7
        if version is None or version >= self.version:
            return self._current.get(address, 0)
        history = self._history.get(address)
        if not history:
            return 0
        index = bisect_right(history, (version, XLEN_MASK + 1)) - 1
        return history[index][1] if index >= 0 else 0

    def read16(self, address, version=None):
        word = self.read64(address, version)
        return (word >> (8 * (address & 6))) & 0xFFFF

    def read_error(self, address, version=None):
        """True when a read of this address answers with a bus error."""
        page = address & ~(PAGE_SIZE - 1)
        word_errors = self._word_errors.get(page, {})
        return (_flag_at(self._errors.get(page), version)
                or _flag_at(word_errors.get(address & ~7), version))

    def last_change(self, address, version):
        """Version of the last write to this word at or before the given version."""
        history = self._history.get(address & ~7)
        if not history:
            return 0
        index = bisect_right(history, (version, XLEN_MASK + 1)) - 1
        return history[index][0] if index >= 0 else 0

    def last_error_change(self, address, version):
        """Version of the last error change in the page holding address, words included."""
        page = address & ~(PAGE_SIZE - 1)
        histories = [self._errors.get(page)] + list(self._word_errors.get(page, {}).values())
        return max(_change_at(history, version) for history in histories)

    # Versions
    def _advance(self):
        self.version += 1
        self.version_times.append((self.version, self.clock()))

    def touch(self):
        """Start a new version with no memory change, for a change of configuration."""
        self._advance()
        return self.version

    def version_at(self, time):
        """Latest version that had started at the given time."""
        low, high = 0, len(self.version_times)
        while low < high:
            middle = (low + high) // 2
            if self.version_times[middle][1] <= time:
                low = middle + 1
            else:
                high = middle
        return self.version_times[low - 1][0] if low else 0

    # Writes
    def write64(self, address, value):
        address &= ~7
        value &= XLEN_MASK
        self._advance()
        self._current[address] = value
        self._history.setdefault(address, []).append((self.version, value))
        data = value.to_bytes(8, "little")
        for listener in self.listeners:
            listener(address, data)
        return self.version

    def write16(self, address, value):
        shift = 8 * (address & 6)
        word = self.read64(address)
        word = (word & ~(0xFFFF << shift)) | ((value & 0xFFFF) << shift)
        return self.write64(address, word)

    def set_error(self, address, error=True):
        """Make every read of the 4 KiB page holding address answer with a bus error."""
        page = address & ~(PAGE_SIZE - 1)
        self._advance()
        self._errors.setdefault(page, []).append((self.version, bool(error)))
        return self.version

    def set_word_error(self, address, error=True):
        """Make reads of the one 64-bit word at address answer with a bus error."""
        page = address & ~(PAGE_SIZE - 1)
        self._advance()
        words = self._word_errors.setdefault(page, {})
        words.setdefault(address & ~7, []).append((self.version, bool(error)))
        return self.version

    # Bulk views for loading a bus memory
    def words(self):
        return dict(self._current)

    def pages(self):
        """Every 4 KiB page that holds a written word, as (address, bytes)."""
        pages = {}
        for address, value in self._current.items():
            page = address & ~(PAGE_SIZE - 1)
            buffer = pages.setdefault(page, bytearray(PAGE_SIZE))
            offset = address - page
            buffer[offset:offset + 8] = value.to_bytes(8, "little")
        return sorted((page, bytes(buffer)) for page, buffer in pages.items())

    def error_pages(self):
        return sorted(page for page, history in self._errors.items() if history[-1][1])

    def error_words(self):
        return sorted(address for words in self._word_errors.values()
                      for address, history in words.items() if history[-1][1])


def _flag_at(history, version):
    if not history:
        return False
    if version is None:
        return history[-1][1]
    index = bisect_right(history, (version, 2)) - 1
    return history[index][1] if index >= 0 else False


def _change_at(history, version):
    if not history:
        return 0
    index = bisect_right(history, (version, 2)) - 1
    return history[index][0] if index >= 0 else 0


class Allocator:
    """Hands out aligned, zero-filled blocks from one address range."""

    def __init__(self, base, size):
        self.base = base
        self.limit = base + size
        self.next = base

    def alloc(self, size=PAGE_SIZE, align=None):
        align = align or size
        address = (self.next + align - 1) & ~(align - 1)
        if address + size > self.limit:
            raise MemoryError(f"allocator at {self.base:#x} is out of space")
        self.next = address + size
        return address
