"""Backdoor access to the stored words of one ptr_ram or ptr_ram_ways."""

from cocotb.handle import Immediate
from cocotb.types import LogicArray

# Every table word is 32 data bits and seven check bits
CODE_BITS = 39


class RamBackdoor:
    """Reads and writes the words of a ptr_ram, whether flops or macros hold them.

    A macro build spreads word A over the columns of row A // D, at
    g_macro.g_row[R].g_col[C].g_cell.u_macro.mem[A % D], with D and W the
    depth and width of the macro the wrapper chose. Bit B of the word is bit
    B % W of column B // W. The geometry is read from the build, so the same
    code serves every size.
    """

    def __init__(self, ram):
        self.ram = ram
        try:
            self.macro = ram.g_macro
        except AttributeError:
            self.macro = None

        # Read the flop array size
        if self.macro is None:
            self.mem = ram.g_flop.mem
            self.depth = len(self.mem)
            self.width = len(self.mem[0].value)
            self.macro_depth = self.depth
            self.macro_width = self.width
            self.rows = 1
            self.columns = 1
            return

        # Probe the macro tiling
        first = self.macro.g_row[0].g_col[0].g_cell.u_macro
        self.macro_depth = len(first.mem)
        self.macro_width = len(first.mem[0].value)
        self.rows = self._count(lambda n: self.macro.g_row[n].g_col[0].g_cell.u_macro)
        self.columns = self._count(lambda n: self.macro.g_row[0].g_col[n].g_cell.u_macro)
        self.depth = self.rows * self.macro_depth
        # Includes the zero pad bits of the last column
        self.width = self.columns * self.macro_width

    @staticmethod
    def _count(probe):
        count = 0
        while True:
            try:
                probe(count)
            except (AttributeError, IndexError):
                return count
            count += 1

    def cell(self, address, column):
        """Handle of the macro word or flop word that holds part of a word."""
        if self.macro is None:
            return self.mem[address]
        row = self.macro.g_row[address // self.macro_depth]
        return row.g_col[column].g_cell.u_macro.mem[address % self.macro_depth]

    def read_bits(self, address, low, count):
        """Bits low + count - 1 down to low of one word."""
        value = 0
        for column in range(low // self.macro_width, (low + count - 1) // self.macro_width + 1):
            part = self.cell(address, column).value.to_unsigned()
            value |= part << (column * self.macro_width)
        return value >> low & ((1 << count) - 1)

    def write_bits(self, address, low, count, value):
        """Replace bits low + count - 1 down to low of one word."""
        mask = ((1 << count) - 1) << low
        value = (value << low) & mask
        for column in range(low // self.macro_width, (low + count - 1) // self.macro_width + 1):
            handle = self.cell(address, column)
            base = column * self.macro_width
            column_mask = (mask >> base) & ((1 << self.macro_width) - 1)
            old = handle.value.to_unsigned()
            # Write at once, because a field can share a column with the next
            # one written in the same step, and a scheduled write would then
            # undo the first.
            handle.value = Immediate((old & ~column_mask) | ((value >> base) & column_mask))

    def read(self, address):
        return self.read_bits(address, 0, self.width)

    def write(self, address, value):
        self.write_bits(address, 0, self.width, value)

    def field(self, address, low, count):
        return RamField(self, address, low, count)


class WaysBackdoor(RamBackdoor):
    """Reads and writes the words of a ptr_ram_ways as if its ways were one RAM side by side.

    Way W is the ptr_ram at g_way[W].u_ram. Each way holds whole code words
    and its pad bits are fewer than one code word, so way W starts at bit
    W times the code words of one way.
    """

    def __init__(self, ram):
        self.ram = ram
        self.ways = [RamBackdoor(ram.g_way[index].u_ram)
                     for index in range(self._count(lambda n: ram.g_way[n].u_ram))]
        self.way_width = self.ways[0].width // CODE_BITS * CODE_BITS
        self.depth = self.ways[0].depth
        self.width = len(self.ways) * self.way_width

    def read_bits(self, address, low, count):
        value = 0
        for index in range(low // self.way_width, (low + count - 1) // self.way_width + 1):
            value |= self.ways[index].read_bits(address, 0, self.way_width) << (index * self.way_width)
        return value >> low & ((1 << count) - 1)

    def write_bits(self, address, low, count, value):
        for index in range(low // self.way_width, (low + count - 1) // self.way_width + 1):
            base = index * self.way_width
            part_low = max(low, base)
            part_high = min(low + count, base + self.way_width)
            part = value >> (part_low - low) & ((1 << (part_high - part_low)) - 1)
            self.ways[index].write_bits(address, part_low - base, part_high - part_low, part)


class RamField:
    """A bit field of one word, read and written through .value like a signal handle."""

    def __init__(self, backdoor, address, low, count):
        self.backdoor = backdoor
        self.address = address
        self.low = low
        self.count = count

    @property
    def value(self):
        bits = self.backdoor.read_bits(self.address, self.low, self.count)
        return LogicArray.from_unsigned(bits, self.count)

    @value.setter
    def value(self, bits):
        self.backdoor.write_bits(self.address, self.low, self.count, int(bits))


# One backdoor per RAM, so that each tiling is probed once
_backdoors = {}


def ram_backdoor(ram):
    path = ram._path
    if path not in _backdoors:
        try:
            ram.g_way
        except AttributeError:
            _backdoors[path] = RamBackdoor(ram)
        else:
            _backdoors[path] = WaysBackdoor(ram)
    return _backdoors[path]
